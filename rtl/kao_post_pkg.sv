// Posterior datapath definitions

package kao_post_pkg;

  import kao_pkg::*;

  // Widths
  localparam int unsigned DiffW = PostW + 1;
  localparam int unsigned EdgeMsgW = MsgW + 1;
  localparam int unsigned DeltaW = 8;
  localparam int unsigned SumW = 11;
  localparam int unsigned WideW = 16;
  localparam logic signed [WideW-1:0] WideMax = WideW'(PostMax);
  localparam logic signed [WideW-1:0] WideMin = -WideW'(PostMax);

  // Write-back stages, tail k holds the beat in stage W - k
  localparam int unsigned TailLast = 5;

  typedef logic [Slots-1:0][Lanes-1:0][PostW-1:0] post_beat_t;
  typedef logic [Slots-1:0][Lanes-1:0][DeltaW-1:0] delta_beat_t;
  typedef logic [Slots-1:0][Lanes-1:0][DiffW-1:0] operand_beat_t;
  typedef logic [Slots-1:0][Lanes-1:0][SumW-1:0] sum_beat_t;

  // Old message of one beat and lane
  typedef struct packed {
    logic [MagW-1:0]  min1;
    logic [MagW-1:0]  min2;
    logic [EdgeW-1:0] index;
    logic [Slots-1:0] sign;
  } edge_row_t;

  typedef edge_row_t [Lanes-1:0] edge_line_t;

  // Beat descriptor after the forward path
  typedef struct packed {
    logic valid;
    logic [ColW-1:0] col;
    logic [LaneW-1:0] inverse_x;
    logic [LaneW-1:0] inverse_y;
    logic merge_next;
  } late_slot_t;

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    beat_kind_e kind;
    logic [LayerW-1:0] layer;
    logic [BeatW-1:0] beat;
    logic last;
    logic iter_tag;
    logic iter_last;
    logic [ColW-1:0] col;
    late_slot_t [Slots-1:0] slot;
  } late_t;

  typedef late_t [TailLast:0] tail_t;

  // Shifter geometry of one context
  typedef struct packed {
    logic [ZW-1:0] z;
    logic [ZW-1:0] m;
    logic [Lanes-1:0][LaneW-1:0] lane_col;
  } shift_geom_t;

  // Arithmetic helpers
  function automatic logic [PostW-1:0] saturate(logic signed [WideW-1:0] value);
    if (value > WideMax) begin
      return PostW'(PostMax);
    end
    if (value < WideMin) begin
      return PostW'(-PostMax);
    end
    return value[PostW-1:0];
  endfunction

  function automatic edge_row_t beat_row(cmsg_t message, logic [BeatW-1:0] beat);
    edge_row_t row;
    row.min1  = message.min1;
    row.min2  = message.min2;
    row.index = message.index;
    row.sign  = message.sign[beat*Slots+:Slots];
    return row;
  endfunction

  function automatic logic signed [EdgeMsgW-1:0] edge_message(
      edge_row_t row, logic [BeatW-1:0] beat, logic [SlotW-1:0] slot);
    logic [EdgeMsgW-1:0] magnitude;
    magnitude = EdgeMsgW'((row.index == {beat, slot}) ? row.min2 : row.min1);
    return row.sign[slot] ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  // Place column col of context ctx in the posterior banks
  function automatic logic [BankAddrW-1:0] bank_address(ctx_t ctx, logic [ColW-1:0] col);
    return BankAddrW'(ctx) * BankAddrW'(Cols) + BankAddrW'(col);
  endfunction

  // Check that a bank word lies in the region of a context
  function automatic logic in_bank_region(logic [BankAddrW-1:0] address, ctx_t ctx);
    int unsigned base;
    base = int'(ctx) * Cols;
    return int'(address) >= base && int'(address) < base + Cols;
  endfunction

  // One-hot block of a context, for the access counts
  function automatic logic [Blocks-1:0] block_select(ctx_t ctx);
    return Blocks'(1) << ctx_block(ctx);
  endfunction

  function automatic logic [LaneW-1:0] inverse_amount(logic [LaneW-1:0] amount,
                                                      logic [ZW-1:0] period);
    return (amount == '0) ? '0 : LaneW'(period - ZW'(amount));
  endfunction

  function automatic logic is_layer(beat_kind_e kind);
    return kind == BeatLayer;
  endfunction

  function automatic logic is_pass_read(beat_kind_e kind);
    return kind == BeatSolve || kind == BeatCapture;
  endfunction

  function automatic logic writes_back(beat_kind_e kind);
    return kind inside {BeatLayer, BeatInject};
  endfunction

endpackage
