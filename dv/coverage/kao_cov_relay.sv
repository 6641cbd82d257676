// Solution selection cover points

`include "kao_assert.svh"

module kao_cov_relay
  import kao_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               select_i,
    input ctx_t               select_ctx_i,
    input logic               has_best_i,
    input logic [WeightW-1:0] weight_i,
    input logic [WeightW-1:0] best_weight_i,
    input logic [Contexts-1:0] xchg_done_i,
    input logic [Contexts-1:0] xchg_copy_i
);

  // Compare a later solution with the best one
  logic later_solution;
  assign later_solution = select_i && has_best_i;

  `KAO_COVER(SecondSolutionWins, later_solution && weight_i < best_weight_i)
  `KAO_COVER(SecondSolutionLosesTie, later_solution && weight_i == best_weight_i)

  // Select and copy in every block
  for (genvar b = 0; b < Blocks; b++) begin : g_block
    `KAO_COVER(SelectionInBlock, select_i && ctx_block(select_ctx_i) == block_t'(b))
    `KAO_COVER(CopyInBlock, |(xchg_done_i[2*b+:2] & xchg_copy_i[2*b+:2]))
  end

endmodule

bind kao_relay kao_cov_relay u_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .select_i     (select_valid && !select_capture),
    .select_ctx_i (select_ctx),
    .has_best_i   (has_best_q[select_ctx]),
    .weight_i     (select_weight),
    .best_weight_i(best_weight_q[select_ctx]),
    .xchg_done_i  (xchg_done_o),
    .xchg_copy_i  (xchg_copy_o)
);
