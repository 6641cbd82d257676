// Control-system model for the syndrome stream of one block

package kao_tb_source_pkg;
  import kao_pkg::*;
  import kao_tb_pkg::*;

  class kao_tb_source;
    // Pacing knobs, set by the test
    int unsigned pace = RoundCycles;
    int unsigned jitter = 40;
    int unsigned pause_percent = 0;
    int unsigned pause_cycles = 3000;
    int unsigned seed = 1;

    // Last-round flag and error injection, set by the test
    tb_last_mode_e last_mode = LastAtReadout;
    tb_inject_e inject_kind = InjectNone;
    int unsigned inject_round = 0;

    // Observed stream
    longint unsigned stall_cycles;
    longint unsigned count_from;
    longint unsigned halted_stalls;
    int unsigned sent_beats;
    int unsigned sent_rounds;
    longint unsigned round_done_cycle;
    bit busy;
    bit abort;
    bit injected_now;
    bit injected_done;

    kao_tb_rng rng;
    virtual kao_tb_block_if vif;
    int unsigned block;

    // Beat on the port since the last edge
    bit valid;
    logic [SynDataW-1:0] data_q;
    logic [SynUserW-1:0] user_q;
    bit last_q;

    // Beats waiting for the stream, the head is on the port
    tb_line_t queue_line[$];
    bit queue_last[$];
    bit queue_injected[$];

    function void queue_beat(tb_line_t line, bit last, bit injected);
      queue_line.push_back(line);
      queue_last.push_back(last);
      queue_injected.push_back(injected);
    endfunction

    function void flush();
      queue_line.delete();
      queue_last.delete();
      queue_injected.delete();
    endfunction

    // Position of the X beat of the last syndrome round, or -1 when no round is flagged
    function int last_round_position(tb_line_t lines[$]);
      int readout = -1;
      int z_beat;
      if (last_mode == LastClear) return -1;
      foreach (lines[position]) begin
        if (lines[position].final_flag) begin
          readout = position;
          break;
        end
      end
      if (readout < 0 && last_mode != LastAtEnd) return -1;
      z_beat = (readout < 0) ? lines.size() - 1 : readout - 1;
      if (z_beat < 1 || !lines[z_beat].basis || lines[z_beat-1].basis ||
          lines[z_beat-1].final_flag) begin
        return -1;
      end
      return z_beat - 1;
    endfunction

    // Play a list of stream beats, one round per pacing interval
    task play(tb_line_t lines[$], int unsigned max_rounds = 32'hFFFF_FFFF);
      longint unsigned start;
      longint unsigned offset = 0;
      int unsigned position = 0;
      int unsigned round_index = 0;
      int flagged = last_round_position(lines);
      bit x_flag = 0;
      bit after_last = 0;
      rng = new(seed, 11 + 16 * block);
      busy = 1;
      abort = 0;
      sent_beats = 0;
      sent_rounds = 0;
      injected_done = 0;
      @(vif.cb);
      start = cycle;
      while (position < lines.size() && round_index < max_rounds && !abort) begin
        tb_line_t round_lines[$];
        longint signed due;
        int unsigned round_start = position;

        // Gather the beats of one round
        do begin
          round_lines.push_back(lines[position]);
          position++;
        end while (!(round_lines[$].basis || round_lines[$].final_flag) && position < lines.size());

        // Wait for the round's slot
        if (pause_percent != 0 && rng.chance(pause_percent)) offset += pause_cycles;
        due = longint'(start + offset + longint'(round_index) * pace) +
            longint'(rng.below(2 * jitter + 1)) - longint'(jitter);
        while (longint'(cycle) < due && !abort) @(vif.cb);

        // Send the round, corrupted where the test asks
        foreach (round_lines[beat]) begin
          tb_line_t line = round_lines[beat];
          bit tlast = line.basis || line.final_flag;
          bit injected = 0;
          bit readout_kind = inject_kind inside {InjectReadoutWrongBasis, InjectReadoutNoLast,
                                                 InjectLastOnReadout};
          line.last_flag = (flagged >= 0) && (round_start + beat == flagged ||
                                               round_start + beat == flagged + 1);
          if (!injected_done && (round_index == inject_round || readout_kind)) begin
            case (inject_kind)
              InjectWrongRound:
              if (beat == 0) begin
                line.round = line.round + RoundW'(3);
                injected   = 1;
              end
              InjectWrongBasis:
              if (beat == 0 && !line.final_flag) begin
                line.basis = 1'b1;
                tlast = 1'b0;
                injected = 1;
              end
              InjectMissingLast:
              if (line.basis && !line.final_flag) begin
                tlast = 1'b0;
                injected = 1;
              end
              InjectLastOnX:
              if (!line.basis && !line.final_flag) begin
                tlast = 1'b1;
                injected = 1;
              end
              InjectReadoutWrongBasis:
              if (line.final_flag) begin
                line.basis = !line.basis;
                injected   = 1;
              end
              InjectReadoutNoLast:
              if (line.final_flag) begin
                tlast = 1'b0;
                injected = 1;
              end
              InjectLastOnReadout:
              if (line.final_flag) begin
                line.last_flag = 1'b1;
                injected = 1;
              end
              InjectLastMismatch:
              if (line.basis && !line.final_flag) begin
                line.last_flag = !x_flag;
                injected = 1;
              end
              InjectAfterLast:
              if (!line.final_flag) begin
                line.last_flag = 1'b1;
                after_last = line.basis;
              end
              default: ;
            endcase
          end else if (!injected_done && after_last && beat == 0 && !line.final_flag) begin

            // Offer the X beat of the round after the flagged one
            injected = 1;
          end
          if (!line.basis && !line.final_flag) x_flag = line.last_flag;
          if (injected) injected_done = 1;
          queue_beat(line, tlast, injected);
        end
        while (queue_line.size() != 0 && !abort) @(vif.cb);
        round_done_cycle = cycle;
        round_index++;
        sent_rounds = round_index;
      end

      // Beat after the readout round
      if (inject_kind == InjectAfterReadout && lines.size() != 0 && lines[$].final_flag) begin
        tb_line_t line = lines[$];
        line.final_flag = 1'b0;
        line.basis = 1'b0;
        line.round = line.round + RoundW'(1);
        repeat (pace) @(vif.cb);
        injected_done = 1;
        queue_beat(line, 1'b0, 1'b1);
        while (queue_line.size() != 0 && !abort) @(vif.cb);
      end
      if (abort) flush();
      busy = 0;
    endtask

    function new(int unsigned block);
      this.block = block;
    endfunction

    // Hand accepted beats to the scoreboard at the edge and put the head beat on the port
    // at the falling edge, which also offers a beat queued in the cycle of the edge
    task drive();
      forever begin
        @(vif.cb);
        if (vif.rst_ni && valid && vif.cb.syn_tready) begin
          if (block_sb[block] != null) block_sb[block].syn_accept(data_q, user_q, last_q, injected_now);
          sent_beats++;
          if (queue_line.size() != 0) begin
            void'(queue_line.pop_front());
            void'(queue_last.pop_front());
            void'(queue_injected.pop_front());
          end
        end else if (vif.rst_ni && valid && cycle > count_from) begin
          stall_cycles++;
          if (block_sb[block] != null && block_sb[block].halted) halted_stalls++;
        end

        // Change the port on the falling edge
        @(negedge vif.clk_i);
        valid = vif.rst_ni && queue_line.size() != 0;
        if (valid) begin
          data_q = queue_line[0].data;
          user_q = {
            queue_line[0].last_flag, queue_line[0].final_flag, queue_line[0].basis, queue_line[0].round
          };
          last_q = queue_last[0];
          injected_now = queue_injected[0];
        end
        vif.syn_tvalid <= valid;
        vif.syn_tdata <= data_q;
        vif.syn_tuser <= user_q;
        vif.syn_tlast <= last_q;
      end
    endtask
  endclass

endpackage
