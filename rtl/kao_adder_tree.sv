// Eight-term adder tree

`include "kao_assert.svh"

module kao_adder_tree #(
    parameter  int unsigned Width = 8,
    localparam int unsigned SumW  = Width + 3
) (
    input  logic [     7:0][Width-1:0] terms_i,
    output logic [SumW-1:0]            sum_o
);

  logic [3:0][  Width:0] pairs;
  logic [1:0][Width+1:0] quads;

  // Add in three levels of pairs, each level one bit wider
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      pairs[k] = (Width + 1)'(terms_i[2*k]) + (Width + 1)'(terms_i[2*k+1]);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      quads[k] = (Width + 2)'(pairs[2*k]) + (Width + 2)'(pairs[2*k+1]);
    end
    sum_o = SumW'(quads[0]) + SumW'(quads[1]);
  end

  `KAO_ASSERT_INIT(WidthNonZero, Width > 0)

endmodule
