// Configuration image parser

`include "kao_assert.svh"

module kao_csr_parser
  import kao_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic start_i,
    input logic fetch_i,

    // Image words
    input logic                  img_valid_i,
    input logic [ImageWordW-1:0] img_data_i,
    input logic                  img_err_i,
    input logic                  img_last_i,

    // Decoded words
    output img_word_t word_o,

    // Static configuration
    output params_t                params_o,
    output geom_t      [Bases-1:0] geom_o,
    output cfg_write_t             cfg_write_o,

    // Geometry word taken in this cycle, lane columns still filling
    output logic geom_write_o,
    output logic lanes_busy_o
);

  localparam int unsigned EntryW = 32;
  localparam int unsigned ImageSizeW = 7;
  localparam int unsigned ImageExpW = 6;
  localparam int unsigned PartnerW = $bits(partner_t);
  localparam int unsigned CapSumW = IterW + 1;
  localparam int unsigned PairWords = Rows * MaxBeats * Slots / 2;
  localparam int unsigned PairW = $clog2(PairWords);
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;

  typedef enum logic [3:0] {
    RegionHeadMagic,
    RegionHeadParams,
    RegionHeadCaps,
    RegionGeom,
    RegionBanks,
    RegionBase,
    RegionPrior,
    RegionObs,
    RegionStrength,
    RegionPartner,
    RegionCrc
  } region_e;

  // Position of one word in the image
  typedef struct packed {
    region_e region;
    basis_e basis;
    logic [PairW-1:0] pair;
    logic [3:0] word;
    logic [ColW-1:0] col;
    logic [SetW-1:0] set;
  } cursor_t;

  localparam int unsigned CrcInW = 32 + ImageWordW;

  typedef logic [31:0][CrcInW-1:0] crc_masks_t;

  // Tabulate which state and data bits feed each CRC bit after one word
  // The table replaces 64 chained reflected steps, least significant bit first,
  // with one parity per CRC bit over the state and the word.
  function automatic crc_masks_t crc_masks();
    crc_masks_t state;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      state[bit_index] = CrcInW'(1) << bit_index;
    end
    for (int unsigned bit_index = 0; bit_index < ImageWordW; bit_index++) begin
      logic [CrcInW-1:0] feedback = state[0] ^ (CrcInW'(1) << (32 + bit_index));
      for (int unsigned position = 0; position < 32; position++) begin
        state[position] = (position < 31) ? state[position+1] : '0;
        if (CrcPoly[position]) state[position] = state[position] ^ feedback;
      end
    end
    return state;
  endfunction

  localparam crc_masks_t CrcMasks = crc_masks();

  // Fold one image word into the CRC
  function automatic logic [31:0] crc_step64(logic [31:0] crc, logic [ImageWordW-1:0] data);
    logic [31:0] state;
    for (int unsigned position = 0; position < 32; position++) begin
      state[position] = ^(CrcMasks[position] &{data, crc});
    end
    return state;
  endfunction

  cursor_t cursor_q;
  logic [ImageIndexW-1:0] index_q;

  logic in_valid_q;
  logic [ImageWordW-1:0] in_data_q;
  logic in_err_q;
  logic in_last_q;
  logic [ImageIndexW-1:0] in_index_q;
  cursor_t in_cursor_q;

  logic [31:0] crc_q;

  logic [Bases-1:0] lane_busy_q;
  logic [Bases-1:0][LaneW-1:0] lane_index_q;
  logic [Bases-1:0][LaneW-1:0] lane_value_q;

  params_t params_q;
  geom_t [Bases-1:0] geom_q;
  cfg_write_t cfg_write_q;
  logic table_stop_q;

  logic accept;
  cursor_t cursor_d;
  logic [3:0] last_word;
  logic last_col;

  // Take words only while fetching
  assign accept = img_valid_i && fetch_i;

  // Find the last word of a table line
  always_comb begin
    case (cursor_q.region)
      RegionPrior: last_word = 4'(PriorWordsPerCol - 1);
      RegionObs: last_word = 4'(ObsWordsPerCol - 1);
      default: last_word = 4'(StrengthWordsPerCol - 1);
    endcase
  end

  assign last_col = cursor_q.col == ColW'(Cols - 1);

  // Advance the image cursor by one word
  always_comb begin
    cursor_d = cursor_q;
    case (cursor_q.region)
      RegionHeadMagic: cursor_d.region = RegionHeadParams;
      RegionHeadParams: cursor_d.region = RegionHeadCaps;
      RegionHeadCaps: cursor_d.region = RegionGeom;
      RegionGeom: cursor_d.region = RegionBanks;
      RegionBanks: begin
        cursor_d.region = RegionBase;
        cursor_d.pair   = '0;
      end
      RegionBase: begin
        cursor_d.pair = cursor_q.pair + 1'b1;
        if (cursor_q.pair == PairW'(PairWords - 1)) begin
          cursor_d.region = RegionPrior;
          cursor_d.word = '0;
          cursor_d.col = '0;
        end
      end
      RegionPrior, RegionObs, RegionStrength: begin
        cursor_d.word = cursor_q.word + 1'b1;
        if (cursor_q.word == last_word) begin
          cursor_d.word = '0;
          cursor_d.col  = last_col ? '0 : cursor_q.col + 1'b1;
          if (last_col) begin
            case (cursor_q.region)
              RegionPrior: cursor_d.region = RegionObs;
              RegionObs: begin
                cursor_d.region = RegionStrength;
                cursor_d.set = '0;
              end
              default: begin
                cursor_d.set = cursor_q.set + 1'b1;
                if (cursor_q.set == SetW'(StrengthSets - 1)) begin
                  cursor_d.region = RegionPartner;
                end
              end
            endcase
          end
        end
      end
      RegionPartner: begin
        cursor_d.region = (cursor_q.basis == BasisX) ? RegionGeom : RegionCrc;
        cursor_d.basis  = BasisZ;
      end
      default: cursor_d = cursor_q;
    endcase
  end

  // Track the cursor and the input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q <= '0;
      index_q <= '0;
      in_valid_q <= 1'b0;
      in_data_q <= '0;
      in_err_q <= 1'b0;
      in_last_q <= 1'b0;
      in_index_q <= '0;
      in_cursor_q <= '0;
    end else begin
      in_valid_q <= accept;
      if (start_i) begin
        cursor_q <= '0;
        index_q <= '0;
        in_valid_q <= 1'b0;
      end else if (accept) begin
        cursor_q <= cursor_d;
        index_q <= index_q + 1'b1;
        in_data_q <= img_data_i;
        in_err_q <= img_err_i;
        in_last_q <= img_last_i;
        in_index_q <= index_q;
        in_cursor_q <= cursor_q;
      end
    end
  end

  // Decode stage
  logic decode;
  logic [ImageSizeW-1:0] field_z;
  logic [ImageSizeW-1:0] field_l;
  logic [ImageSizeW-1:0] field_m;
  logic [Rows-1:0][BeatCountW-1:0] field_beats;
  logic [2*ImageSizeW-1:0] size_product;
  logic size_bad;
  logic [BeatCountW-1:0] widest_beats;
  logic [LegW-1:0] field_legs;
  logic [SolW-1:0] field_sols;
  scale_mode_e field_mode;
  logic [ScaleW-1:0] field_scale;
  logic scale_bad;
  logic params_bad;
  logic field_corr;
  logic [CapW-1:0] field_corr_cap;
  logic caps_bad;
  logic [CapSumW-1:0] cap_sum;
  logic geometry_bad;
  partner_t [Cols-1:0] field_partner;
  logic partner_bad;
  logic [Cols-1:0][Cols-1:0] x_names_z;
  logic [Cols-1:0][Cols-1:0] z_names_x;
  logic pairing_bad;
  cfg_err_e word_error;
  img_entry_t [1:0] entry;
  logic [RowW-1:0] base_row;
  logic [BeatW-1:0] base_beat;

  assign decode = in_valid_q && fetch_i;
  assign base_row = in_cursor_q.pair[PairW-1];
  assign base_beat = in_cursor_q.pair[PairW-2-:BeatW];

  // Split the geometry word
  assign field_z = in_data_q[6:0];
  assign field_l = in_data_q[14:8];
  assign field_m = in_data_q[22:16];
  assign field_beats[0] = in_data_q[26:24];
  assign field_beats[1] = in_data_q[30:28];
  assign widest_beats = (field_beats[1] > field_beats[0]) ? field_beats[1] : field_beats[0];
  assign size_product = field_l * field_m;
  assign size_bad = (field_z == '0) || (field_z > ImageSizeW'(Lanes)) || (field_l == '0)
      || (field_l > ImageSizeW'(Lanes)) || (field_m == '0) || (field_m > ImageSizeW'(Lanes))
      || (size_product != (2 * ImageSizeW)'(field_z)) || (field_beats[0] > BeatCountW'(MaxBeats))
      || (field_beats[1] > BeatCountW'(MaxBeats));

  // Compare the Z geometry with the X geometry
  assign geometry_bad = params_q.corr_mode && (field_z != ImageSizeW'(geom_q[BasisX].z)
      || field_l != ImageSizeW'(geom_q[BasisX].l) || field_m != ImageSizeW'(geom_q[BasisX].m));

  // Split the parameter word
  assign field_legs = in_data_q[7:4];
  assign field_sols = in_data_q[11:8];
  assign field_mode = scale_mode_e'(in_data_q[12]);
  assign field_scale = in_data_q[20:16];
  assign field_corr = in_data_q[24];
  assign field_corr_cap = in_data_q[37:32];
  assign scale_bad = (field_mode == ScaleOffset) ? (field_scale > ScaleW'(7))
      : ((field_scale < ScaleW'(8)) || (field_scale > ScaleW'(16)));
  assign params_bad = (field_legs == '0) || (field_legs > LegW'(MaxLegs)) || (field_sols == '0)
      || (field_sols > SolW'(MaxLegs)) || scale_bad || (field_corr && field_corr_cap == '0);

  // Check the cap of every leg below the limit, and add them up with the phase-2 cap
  // The status beat counts at most 511 iterations per window, phase 2 included.
  always_comb begin
    caps_bad = 1'b0;
    cap_sum  = CapSumW'(params_q.corr_cap);
    for (int unsigned leg = 0; leg < MaxLegs; leg++) begin
      if ((LegW + 1)'(leg) < (LegW + 1)'(params_q.leg_limit)) begin
        cap_sum = cap_sum + CapSumW'(in_data_q[leg*CapW+:CapW]);
        if (in_data_q[leg*CapW+:CapW] == '0) caps_bad = 1'b1;
      end
    end
    if (params_q.corr_mode && cap_sum > CapSumW'(2 ** IterW - 1)) caps_bad = 1'b1;
  end

  // Split the partner word
  for (genvar col = 0; col < Cols; col++) begin : g_partner
    assign field_partner[col].paired = in_data_q[col*PartnerW+ColW];
    assign field_partner[col].col = in_data_q[col*PartnerW+:ColW];
  end

  // Check the partner columns, then that X and Z pair each other
  // Both tables are compared as 12 x 12 relations indexed by X column, then Z column. The
  // X table has passed its own column check when the Z word arrives.
  always_comb begin
    partner_bad = 1'b0;
    for (int unsigned col = 0; col < Cols; col++) begin
      if (field_partner[col].paired && field_partner[col].col >= ColW'(Cols)) partner_bad = 1'b1;
    end
    partner_bad = partner_bad && params_q.corr_mode;
  end

  always_comb begin
    for (int unsigned col_x = 0; col_x < Cols; col_x++) begin
      for (int unsigned col_z = 0; col_z < Cols; col_z++) begin
        x_names_z[col_x][col_z] = geom_q[BasisX].partner[col_x].paired
            && geom_q[BasisX].partner[col_x].col == ColW'(col_z);
        z_names_x[col_x][col_z] = field_partner[col_z].paired
            && field_partner[col_z].col == ColW'(col_x);
      end
    end
  end

  assign pairing_bad = params_q.corr_mode && in_cursor_q.basis == BasisZ && x_names_z != z_names_x;

  // Decode both entries of a base word
  for (genvar position = 0; position < 2; position++) begin : g_decode
    localparam int unsigned Base = position * EntryW;
    logic [ColW-1:0] column;
    logic [ImageExpW:0] exponent_x;
    logic [ImageExpW:0] exponent_y;
    logic [SlotW-1:0] bank;
    logic [ZW-1:0] length_l;
    logic [ZW-1:0] length_m;
    logic [BeatCountW-1:0] row_beats;

    assign column = in_data_q[Base+4+:ColW];
    assign exponent_x = {1'b0, in_data_q[Base+8+:ImageExpW]};
    assign exponent_y = {1'b0, in_data_q[Base+16+:ImageExpW]};
    assign length_l = geom_q[in_cursor_q.basis].l;
    assign length_m = geom_q[in_cursor_q.basis].m;
    assign row_beats = geom_q[in_cursor_q.basis].row_beats[base_row];
    assign bank = (column < ColW'(Cols)) ? geom_q[in_cursor_q.basis].col_bank[column] : '0;

    always_comb begin
      entry[position].valid = in_data_q[Base];
      entry[position].offset = in_data_q[Base+1];
      entry[position].col = column;
      entry[position].shift_x = exponent_x[LaneW-1:0] * length_m[LaneW-1:0];
      entry[position].shift_y = exponent_y[LaneW-1:0];
      entry[position].slot = bank - SlotW'(in_data_q[Base+1]);
      if (column >= ColW'(Cols)) begin
        entry[position].error = CfgErrColumn;
      end else if (exponent_x >= (ImageExpW + 1)'(length_l)
          || exponent_y >= (ImageExpW + 1)'(length_m)) begin
        entry[position].error = CfgErrShift;
      end else if (BeatCountW'(base_beat) >= row_beats) begin
        entry[position].error = CfgErrDegree;
      end else begin
        entry[position].error = CfgOk;
      end
    end
  end

  // Pick the word-level error
  always_comb begin
    word_error = CfgOk;
    if (in_err_q) begin
      word_error = CfgErrBus;
    end else begin
      case (in_cursor_q.region)
        RegionHeadMagic: begin
          if (in_data_q[31:0] != ImageMagic || in_data_q[39:32] != ImageVersion) begin
            word_error = CfgErrMagic;
          end
        end
        RegionHeadParams: if (params_bad) word_error = CfgErrParam;
        RegionHeadCaps: if (caps_bad) word_error = CfgErrParam;
        RegionGeom: begin
          if (size_bad) begin
            word_error = CfgErrSize;
          end else if (in_cursor_q.basis == BasisZ && geometry_bad) begin
            word_error = CfgErrGeometry;
          end
        end
        RegionPartner: begin
          if (partner_bad) begin
            word_error = CfgErrPartner;
          end else if (pairing_bad) begin
            word_error = CfgErrPairing;
          end
        end
        RegionCrc: if (in_data_q[31:0] != ~crc_q) word_error = CfgErrCrc;
        default: word_error = CfgOk;
      endcase
    end
  end

  // Fold the CRC, forward table lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
      cfg_write_q <= '0;
      table_stop_q <= 1'b0;
    end else begin
      cfg_write_q.valid <= 1'b0;
      if (start_i) begin
        crc_q <= '1;
        table_stop_q <= 1'b0;
      end else if (decode) begin
        // Stop table writes at a bus error, so no line is written out of order
        if (in_err_q) begin
          table_stop_q <= 1'b1;
        end
        if (in_cursor_q.region != RegionCrc) begin
          crc_q <= crc_step64(crc_q, in_data_q);
        end
        if (in_cursor_q.region inside {RegionPrior, RegionObs, RegionStrength}) begin
          cfg_write_q.valid <= !in_err_q && !table_stop_q;
          case (in_cursor_q.region)
            RegionPrior: begin
              cfg_write_q.table_id <= TablePrior;
              cfg_write_q.last <= in_cursor_q.word == 4'(PriorWordsPerCol - 1);
            end
            RegionObs: begin
              cfg_write_q.table_id <= TableObs;
              cfg_write_q.last <= in_cursor_q.word == 4'(ObsWordsPerCol - 1);
            end
            default: begin
              cfg_write_q.table_id <= TableStrength;
              cfg_write_q.last <= in_cursor_q.word == 4'(StrengthWordsPerCol - 1);
            end
          endcase
          cfg_write_q.basis <= in_cursor_q.basis;
          cfg_write_q.set   <= (in_cursor_q.region == RegionStrength) ? in_cursor_q.set : '0;
          cfg_write_q.col   <= in_cursor_q.col;
          cfg_write_q.word  <= in_cursor_q.word;
          cfg_write_q.data  <= in_data_q;
        end
      end
    end
  end

  // Capture parameters and geometry, fill lane columns one lane per cycle
  // Each basis fills its own lane columns, so a geometry word of the other basis
  // arriving within 64 words does not cut a fill short.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      params_q <= '0;
      params_q.max_beats <= BeatCountW'(1);
      geom_q <= '0;
      lane_busy_q <= '0;
      lane_index_q <= '0;
      lane_value_q <= '0;
    end else if (start_i) begin
      params_q <= '0;
      params_q.max_beats <= BeatCountW'(1);
      geom_q <= '0;
      lane_busy_q <= '0;
      lane_index_q <= '0;
      lane_value_q <= '0;
    end else begin
      for (int unsigned basis = 0; basis < Bases; basis++) begin
        if (lane_busy_q[basis]) begin
          geom_q[basis].lane_col[lane_index_q[basis]] <= lane_value_q[basis];
          lane_index_q[basis] <= lane_index_q[basis] + 1'b1;
          lane_value_q[basis] <= (ZW'(lane_value_q[basis]) + 1'b1 == geom_q[basis].m) ? '0
              : lane_value_q[basis] + 1'b1;
          if (lane_index_q[basis] == LaneW'(Lanes - 1)) begin
            lane_busy_q[basis] <= 1'b0;
          end
        end
      end
      if (decode && !in_err_q) begin
        case (in_cursor_q.region)
          RegionHeadParams: begin
            params_q.mem_basis   <= basis_e'(in_data_q[0]);
            params_q.leg_limit   <= field_legs;
            params_q.sol_count   <= field_sols;
            params_q.scale_mode  <= field_mode;
            params_q.scale_param <= field_scale;
            params_q.corr_mode   <= field_corr;
            params_q.corr_cap    <= field_corr_cap;
          end
          RegionHeadCaps: begin
            for (int unsigned leg = 0; leg < MaxLegs; leg++) begin
              params_q.leg_cap[leg] <= in_data_q[leg*CapW+:CapW];
            end
          end
          RegionGeom: begin
            geom_q[in_cursor_q.basis].z <= ZW'(field_z);
            geom_q[in_cursor_q.basis].l <= ZW'(field_l);
            geom_q[in_cursor_q.basis].m <= ZW'(field_m);
            geom_q[in_cursor_q.basis].row_beats <= field_beats;
            geom_q[in_cursor_q.basis].first_row_mask <= in_data_q[33:32];
            geom_q[in_cursor_q.basis].final_col_mask <= in_data_q[47:36];
            for (int unsigned lane = 0; lane < Lanes; lane++) begin
              geom_q[in_cursor_q.basis].lane_mask[lane] <= ImageSizeW'(lane) < field_z;
            end
            if (widest_beats > params_q.max_beats) begin
              params_q.max_beats <= widest_beats;
            end
            lane_busy_q[in_cursor_q.basis]  <= 1'b1;
            lane_index_q[in_cursor_q.basis] <= '0;
            lane_value_q[in_cursor_q.basis] <= '0;
          end
          RegionBanks: begin
            for (int unsigned col = 0; col < Cols; col++) begin
              geom_q[in_cursor_q.basis].col_bank[col] <= in_data_q[col*SlotW+:SlotW];
            end
          end
          // Keep every column unpaired with the mode clear, as the table is then unchecked
          RegionPartner: begin
            for (int unsigned col = 0; col < Cols; col++) begin
              geom_q[in_cursor_q.basis].partner[col].paired <= field_partner[col].paired
                  && params_q.corr_mode;
              geom_q[in_cursor_q.basis].partner[col].col <= field_partner[col].col;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Hand the decoded word to the table checker
  always_comb begin
    word_o = '0;
    word_o.valid = decode;
    word_o.index = in_index_q;
    word_o.error = word_error;
    word_o.base = in_cursor_q.region == RegionBase;
    word_o.last = in_last_q;
    word_o.basis = in_cursor_q.basis;
    word_o.row = base_row;
    word_o.beat = base_beat;
    word_o.entry = entry;
  end

  assign params_o = params_q;
  assign geom_o = geom_q;
  assign cfg_write_o = cfg_write_q;
  assign geom_write_o = decode && !in_err_q && in_cursor_q.region == RegionGeom;
  assign lanes_busy_o = |lane_busy_q;

`ifndef KAO_ASSERTIONS_OFF
  // Index of a word of a basis section
  function automatic logic [ImageIndexW-1:0] section_word(basis_e basis, int unsigned offset);
    return ImageIndexW'(ImageHeaderWords + offset) + ((basis == BasisZ) ? ImageIndexW'(
        BasisSectionWords) : '0);
  endfunction

  // Check that the regions tile the section
  `KAO_ASSERT_INIT(PriorsAfterBase, SectionPriors == SectionBaseTable + PairWords)
  `KAO_ASSERT_INIT(ObsAfterPriors, SectionObs == SectionPriors + Cols * PriorWordsPerCol)
  `KAO_ASSERT_INIT(StrengthsAfterObs, SectionStrengths == SectionObs + Cols * ObsWordsPerCol)
  `KAO_ASSERT_INIT(PartnerAfterStrengths,
                   SectionPartner == SectionStrengths + StrengthSets * Cols * StrengthWordsPerCol)
  `KAO_ASSERT_INIT(PartnerLast, BasisSectionWords == SectionPartner + 1)

  // Find the first word of each region
  logic region_start;
  logic [ImageIndexW-1:0] region_index;
  always_comb begin
    region_start = 1'b1;
    case (in_cursor_q.region)
      RegionGeom: region_index = section_word(in_cursor_q.basis, SectionGeometry);
      RegionBanks: region_index = section_word(in_cursor_q.basis, SectionBanks);
      RegionPrior: region_index = section_word(in_cursor_q.basis, SectionPriors);
      RegionObs: region_index = section_word(in_cursor_q.basis, SectionObs);
      RegionStrength: region_index = section_word(in_cursor_q.basis, SectionStrengths);
      RegionPartner: region_index = section_word(in_cursor_q.basis, SectionPartner);
      default: begin
        region_start = 1'b0;
        region_index = '0;
      end
    endcase
    if (in_cursor_q.word != '0 || in_cursor_q.col != '0 || in_cursor_q.set != '0) begin
      region_start = 1'b0;
    end
  end

  `KAO_ASSERT(RegionAtOffset, in_valid_q && region_start |-> in_index_q == region_index)

  // Find any paired column
  logic any_paired;
  always_comb begin
    any_paired = 1'b0;
    for (int unsigned basis = 0; basis < Bases; basis++) begin
      for (int unsigned col = 0; col < Cols; col++) begin
        any_paired = any_paired || geom_q[basis].partner[col].paired;
      end
    end
  end

  `KAO_ASSERT_NEVER(PairedWithoutMode, any_paired && !params_q.corr_mode)
`endif

  `KAO_ASSERT(LastIsCrcWord, in_valid_q && in_last_q |-> in_cursor_q.region == RegionCrc)
  `KAO_ASSERT(LastIndex, in_valid_q && in_last_q |-> in_index_q == ImageIndexW'(ImageWords - 1))
  `KAO_ASSERT(CursorHeldWhenIdle, !accept && !start_i |=> $stable(cursor_q) && $stable(index_q))
  `KAO_ASSERT_NEVER(IndexPastEnd, in_valid_q && in_index_q >= ImageIndexW'(ImageWords))

endmodule
