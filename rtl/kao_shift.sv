// Lane shifter for the block permutation

`include "kao_assert.svh"

module kao_shift #(
    parameter int unsigned ElemWidth = 8,
    parameter int unsigned Lanes = 64,
    localparam int unsigned IndexWidth = Lanes > 1 ? $clog2(Lanes) : 1,
    localparam int unsigned CountWidth = $clog2(Lanes + 1)
) (
    input  logic [     Lanes-1:0][ ElemWidth-1:0] data_i,
    input  logic                                  axis_i,
    input  logic [IndexWidth-1:0]                 amount_i,
    input  logic [CountWidth-1:0]                 z_i,
    input  logic [CountWidth-1:0]                 m_i,
    input  logic [     Lanes-1:0][IndexWidth-1:0] lane_col_i,
    output logic [     Lanes-1:0][ ElemWidth-1:0] data_o
);

  localparam int unsigned VectorWidth = Lanes * ElemWidth;

  logic [ CountWidth-1:0] period;
  logic [ CountWidth-1:0] wrap_amount;
  logic [VectorWidth-1:0] down_shifted;
  logic [VectorWidth-1:0] up_shifted;

  // Select the rotation period
  assign period = axis_i ? z_i : m_i;
  assign wrap_amount = period - CountWidth'(amount_i);

  // Shift toward lane 0 by the amount
  always_comb begin
    down_shifted = data_i;
    for (int unsigned level = 0; level < IndexWidth; level++) begin
      if (amount_i[level]) begin
        down_shifted = down_shifted >> ((1 << level) * ElemWidth);
      end
    end
  end

  // Shift away from lane 0 by the period minus the amount
  // A wrap amount equal to the full period truncates to zero, which is fine
  // because no lane selects the wrapped copy when the amount is zero.
  always_comb begin
    up_shifted = data_i;
    for (int unsigned level = 0; level < IndexWidth; level++) begin
      if (wrap_amount[level]) begin
        up_shifted = up_shifted << ((1 << level) * ElemWidth);
      end
    end
  end

  // Pick the wrapped copy per lane, clear unused lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [CountWidth:0] position;
    logic wrapped;

    assign position = axis_i ? (CountWidth + 1)'(lane) + (CountWidth + 1)'(amount_i)
                             : (CountWidth + 1)'(lane_col_i[lane]) + (CountWidth + 1)'(amount_i);
    assign wrapped = position >= {1'b0, period};

    always_comb begin
      if ((CountWidth)'(lane) >= z_i) begin
        data_o[lane] = '0;
      end else if (wrapped) begin
        data_o[lane] = up_shifted[lane*ElemWidth+:ElemWidth];
      end else begin
        data_o[lane] = down_shifted[lane*ElemWidth+:ElemWidth];
      end
    end
  end

  `KAO_ASSERT_INIT(LanesNonZero, Lanes >= 1)
  `KAO_ASSERT_INIT(ElemWidthNonZero, ElemWidth >= 1)

endmodule
