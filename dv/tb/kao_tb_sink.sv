// Frame stream consumer of one block

package kao_tb_sink_pkg;
  import kao_pkg::*;
  import kao_tb_pkg::*;

  class kao_tb_sink;
    // Knobs, set by the test
    int unsigned seed = 1;
    int unsigned ready_percent = 100;
    bit hold;

    // Observations
    int unsigned beats;
    int unsigned windows;
    longint unsigned last_beat_cycle;
    longint unsigned ready_cycles;

    kao_tb_window current;
    kao_tb_rng rng;
    virtual kao_tb_block_if vif;
    int unsigned block;

    // Port state since the last edge
    bit ready;
    bit held_q;
    logic [FrmDataW+FrmUserW:0] payload_q;

    function new(int unsigned block);
      this.block = block;
      reseed(seed);
    endfunction

    function void reseed(int unsigned value);
      seed = value;
      rng  = new(seed, 37 + 16 * block);
    endfunction

    task drive();
      forever begin
        logic valid;
        logic [FrmDataW-1:0] data;
        logic [FrmUserW-1:0] user;
        logic last;
        @(vif.cb);
        if (!vif.rst_ni) begin
          held_q = 0;
          ready = 0;
          current = null;
          @(negedge vif.clk_i);
          vif.frm_tready <= 1'b0;
          continue;
        end
        valid = vif.cb.frm_tvalid;
        data = vif.cb.frm_tdata;
        user = vif.cb.frm_tuser;
        last = vif.cb.frm_tlast;

        // Check the beat stays put until taken
        if (held_q && !valid) tb_error($sformatf("block %0d frame: TVALID withdrawn before TREADY", block));
        if (held_q && valid && payload_q != {data, user, last}) begin
          tb_error($sformatf("block %0d frame: beat changed while TVALID waited", block));
        end
        held_q = valid && !ready;
        payload_q = {data, user, last};
        if (ready) ready_cycles++;

        // Collect windows
        if (valid && ready) begin
          if (current == null) begin
            current = new();
            current.start_ready = ready_cycles;
            current.start_cycle = cycle;
          end
          current.beats.push_back(data);
          current.users.push_back(user);
          beats++;
          last_beat_cycle = cycle;
          if (last) begin
            current.end_cycle = cycle;
            windows++;
            if (block_sb[block] != null) block_sb[block].frame_window(current);
            current = null;
          end else if (current.beats.size() > 1 + CommitRounds * 25) begin
            tb_error($sformatf("block %0d frame: window longer than any window can be, TLAST missing",
                               block));
            current = null;
          end
        end

        // Decide the next cycle's TREADY on the falling edge, after the test's knobs settle
        @(negedge vif.clk_i);
        ready = vif.rst_ni && !hold && (ready_percent >= 100 || rng.chance(ready_percent));
        vif.frm_tready <= ready;
      end
    endtask
  endclass

endpackage
