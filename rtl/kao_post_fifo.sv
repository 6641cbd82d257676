// New message queue

`include "kao_assert.svh"

module kao_post_fifo
  import kao_pkg::*;
#(
    // A message is held from t_last + 10 until the last beat of its layer
    // reaches stage W - 4 at t_last + max_beats + 8, so at most MaxBeats - 1
    // layers wait at once (1-beat layers back to back with W = 16).
    parameter  int unsigned Depth  = MaxBeats - 1,
    localparam int unsigned PtrW   = Depth > 1 ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input cnu_out_t push_i,
    input logic     pop_i,

    output logic                    head_valid_o,
    output ctx_t                    head_ctx_o,
    output logic       [LayerW-1:0] head_layer_o,
    output cmsg_word_t              head_msg_o
);

  typedef struct packed {
    ctx_t ctx;
    logic [LayerW-1:0] layer;
    cmsg_word_t msg;
  } entry_t;

  entry_t [Depth-1:0] entry_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic empty;
  logic full;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + PtrW'(1);
  endfunction

  assign empty = count_q == '0;
  assign full = count_q == CountW'(Depth);

  // Present the head, or the arriving message when empty
  assign head_valid_o = !empty || push_i.valid;
  assign head_ctx_o = empty ? push_i.ctx : entry_q[read_ptr_q].ctx;
  assign head_layer_o = empty ? push_i.layer : entry_q[read_ptr_q].layer;
  assign head_msg_o = empty ? push_i.msg : entry_q[read_ptr_q].msg;

  // Count entries
  always_comb begin
    count_d = count_q;
    if (push_i.valid && !pop_i) begin
      count_d = count_q + CountW'(1);
    end else if (!push_i.valid && pop_i) begin
      count_d = count_q - CountW'(1);
    end
  end

  // Advance the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i.valid) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_d;
    end
  end

  // Store the message
  // A message that is pushed and popped in the same cycle while the queue is
  // empty is still written, because both pointers move past it together.
  always_ff @(posedge clk_i) begin
    if (push_i.valid) begin
      entry_q[write_ptr_q] <= '{ctx: push_i.ctx, layer: push_i.layer, msg: push_i.msg};
    end
  end

  `KAO_ASSERT_INIT(DepthNonZero, Depth >= 1)

  `KAO_ASSERT_KNOWN(PushKnown, push_i.valid)
  `KAO_ASSERT_KNOWN(PopKnown, pop_i)
  `KAO_ASSERT_NEVER(NoOverflow, push_i.valid && !pop_i && full)
  `KAO_ASSERT_NEVER(NoUnderflow, pop_i && empty && !push_i.valid)

endmodule
