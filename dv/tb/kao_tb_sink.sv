// Frame stream consumer

module kao_tb_sink
  import kao_pkg::*;
  import kao_tb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                frm_tvalid_i,
    output logic                frm_tready_o,
    input  logic [FrmDataW-1:0] frm_tdata_i,
    input  logic [FrmUserW-1:0] frm_tuser_i,
    input  logic                frm_tlast_i
);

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
  logic held_q;
  logic [FrmDataW+FrmUserW:0] payload_q;

  initial begin
    rng = new(seed, 37);
    frm_tready_o = 1'b0;
  end

  function automatic void reseed(int unsigned value);
    seed = value;
    rng  = new(seed, 37);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      frm_tready_o <= 1'b0;
      current = null;
    end else begin

      // Check the beat stays put until taken
      if (held_q && !frm_tvalid_i) tb_error("frame: TVALID withdrawn before TREADY");
      if (held_q && frm_tvalid_i && payload_q != {frm_tdata_i, frm_tuser_i, frm_tlast_i}) begin
        tb_error("frame: beat changed while TVALID waited");
      end
      held_q <= frm_tvalid_i && !frm_tready_o;
      payload_q <= {frm_tdata_i, frm_tuser_i, frm_tlast_i};
      if (frm_tready_o) ready_cycles++;

      // Collect windows
      if (frm_tvalid_i && frm_tready_o) begin
        if (current == null) begin
          current = new();
          current.start_ready = ready_cycles;
        end
        current.beats.push_back(frm_tdata_i);
        current.users.push_back(frm_tuser_i);
        beats++;
        last_beat_cycle = cycle;
        if (frm_tlast_i) begin
          current.end_cycle = cycle;
          windows++;
          if (sb != null) sb.frame_window(current);
          current = null;
        end else if (current.beats.size() > 1 + CommitRounds * 25) begin
          tb_error("frame: window longer than any window can be, TLAST missing");
          current = null;
        end
      end

      // Ready for the next cycle
      frm_tready_o <= !hold && (ready_percent >= 100 || rng.chance(ready_percent));
    end
  end

endmodule
