// kaolin-bpd shared definitions

`ifndef KAO_LANES
`define KAO_LANES 64
`endif

`ifndef KAO_BLOCKS
`define KAO_BLOCKS 1
`endif

package kao_pkg;

  // Code geometry
  // The layout flow builds a reduced-lane top with KAO_LANES set below 64. Every
  // other build, and every figure of the block, uses the full 64 lanes.
  localparam int unsigned Lanes = `KAO_LANES;
  // Keep lane indices one bit wide at a single lane to avoid zero-width fields
  localparam int unsigned LaneW = Lanes > 1 ? $clog2(Lanes) : 1;
  localparam int unsigned ZW = $clog2(Lanes + 1);
  localparam int unsigned Slots = 8;
  localparam int unsigned SlotW = 3;
  localparam int unsigned Rows = 2;
  localparam int unsigned RowW = 1;
  localparam int unsigned Cols = 12;
  localparam int unsigned ColW = 4;
  localparam int unsigned MaxBeats = 4;
  localparam int unsigned BeatW = 2;
  localparam int unsigned BeatCountW = 3;
  localparam int unsigned MaxRoundEntries = 48;
  localparam int unsigned EntryCountW = 6;
  localparam int unsigned LayerEdges = MaxBeats * Slots;
  localparam int unsigned EdgeW = 5;

  // Windows and rounds
  localparam int unsigned WinRounds = 8;
  localparam int unsigned WinRoundW = 3;
  localparam int unsigned CommitRounds = 4;
  localparam int unsigned Layers = Rows * WinRounds;
  localparam int unsigned LayerW = 4;
  localparam int unsigned WinCols = WinRounds * Cols;
  localparam int unsigned Bases = 2;

  // Code blocks time-sliced on the engine
  // Blocks is set for the whole build by KAO_BLOCKS (1 to 4). Block b owns context
  // 2b for X and 2b+1 for Z.
  localparam int unsigned Blocks = `KAO_BLOCKS;
  localparam int unsigned BlockW = Blocks > 1 ? $clog2(Blocks) : 1;
  localparam int unsigned Contexts = Bases * Blocks;
  localparam int unsigned CtxW = $clog2(Contexts);
  localparam int unsigned BlockFieldW = 2;
  localparam int unsigned CtxFieldW = 3;
  localparam int unsigned DetW = Rows * Lanes;
  localparam int unsigned RoundW = 16;
  localparam int unsigned WindowW = RoundW - 2;
  localparam int unsigned FifoRounds = 64;
  localparam int unsigned FifoAddrW = 6;
  localparam int unsigned FifoLevelW = 7;
  localparam int unsigned TimeW = 32;
  localparam int unsigned DeadlineW = 16;
  localparam int unsigned RoundCycles = 533;

  // Deadline allowance of each later window for the patch and forward walks
  localparam int unsigned ForwardAllowance = 128;

  // Further allowance of each later window in debug mode for the frame record wait
  // A slot is free within 202 cycles of its accept (two records of 101 beats), a
  // window of the other basis can then hold the commit for 18 cycles, and the next
  // window of the basis comes at least 16 cycles after the accept.
  localparam int unsigned RecordAllowance = 203;

  // Further allowance of every window for each running block beyond the first
  // It covers the last iteration, the final pass and the commit read behind the
  // units and reads of the other blocks' contexts (see the deadline derivation).
  localparam int unsigned ShareAllowance = 160;

  // Arithmetic
  localparam int unsigned PostW = 8;
  localparam int PostMax = 127;
  localparam int unsigned MagW = 5;
  localparam int unsigned MagMax = 31;
  localparam int unsigned MsgW = MagW + 1;
  localparam int unsigned PriorW = 6;
  localparam int unsigned PriorByteW = 8;
  localparam int unsigned StrengthW = 4;
  localparam int unsigned StrengthSets = 4;
  localparam int unsigned SetW = 2;
  localparam int unsigned ObsW = 16;
  localparam int unsigned WeightW = 19;
  localparam int unsigned IterW = 9;
  localparam int unsigned LegW = 4;
  localparam int unsigned MaxLegs = 8;
  localparam int unsigned CapW = 6;
  localparam int unsigned SolW = 4;
  localparam int unsigned ScaleW = 5;
  localparam int unsigned ScoreW = $clog2(Layers * Lanes + 1);

  // Store words
  localparam int unsigned PostWordW = Lanes * PostW;
  localparam int unsigned HardWordW = WinRounds * Lanes;
  localparam int unsigned BankDepth = Contexts * Cols;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned MsgCheckW = 3 * MagW + LayerEdges;
  localparam int unsigned MsgWordW = Lanes * MsgCheckW;
  localparam int unsigned MsgDepth = Contexts * Layers;
  localparam int unsigned MsgAddrW = $clog2(MsgDepth);
  localparam int unsigned PriorWordW = Lanes * PriorW;
  localparam int unsigned PriorPairWordW = 2 * PriorWordW;
  localparam int unsigned CondWordW = HardWordW;
  localparam int unsigned StrengthWordW = Lanes * StrengthW;
  localparam int unsigned ObsWordW = Lanes * ObsW;

  // Pipeline timing, in cycles after the issue cycle (stage 0)
  localparam int unsigned StageBankData = 1;
  localparam int unsigned StageInject = 2;
  localparam int unsigned StageShiftY = 3;
  localparam int unsigned StageShiftX = 4;
  localparam int unsigned StageQ = 5;
  localparam int unsigned StageCnuBeat = 6;
  localparam int unsigned StageCnuAcc = 7;
  localparam int unsigned StageCnuFinal = 8;
  localparam int unsigned CnuLatency = 3;
  localparam int unsigned DeltaAfterLongest = 9;
  localparam int unsigned WriteAfterDelta = 4;
  localparam int unsigned WriteLatencyMax = MaxBeats - 1 + DeltaAfterLongest + WriteAfterDelta;
  localparam int unsigned WriteLatencyW = 5;
  localparam int unsigned LineDepth = 32;
  localparam int unsigned LineAddrW = 5;

  // Configuration image
  localparam logic [31:0] ImageMagic = 32'h4B41_4F49;
  localparam logic [7:0] ImageVersion = 8'd2;
  localparam int unsigned ImageWordW = 64;
  localparam int unsigned ImageHeaderWords = 3;
  localparam int unsigned BasisSectionWords = 611;
  localparam int unsigned ImageWords = ImageHeaderWords + Bases * BasisSectionWords + 1;
  localparam int unsigned ImageBytes = ImageWords * 8;
  localparam int unsigned ImageIndexW = 11;
  localparam int unsigned PriorWordsPerCol = 16;
  localparam int unsigned ObsWordsPerCol = 16;
  localparam int unsigned StrengthWordsPerCol = 4;

  // Word offsets within a basis section
  // Prior words 0 to 7 of a column hold Lambda and words 8 to 15 hold Lambda1.
  localparam int unsigned SectionGeometry = 0;
  localparam int unsigned SectionBanks = 1;
  localparam int unsigned SectionBaseTable = 2;
  localparam int unsigned SectionPriors = 34;
  localparam int unsigned SectionObs = 226;
  localparam int unsigned SectionStrengths = 418;
  localparam int unsigned SectionPartner = 610;

  // AXI and streams
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 2;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned SynDataW = 128;
  localparam int unsigned SynUserW = RoundW + 3;
  localparam int unsigned FrmDataW = 32;
  localparam int unsigned FrmUserW = 3;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned EscRecordWords = 17;
  localparam int unsigned EscSlotBytes = 256;
  localparam int unsigned EscIndexW = 16;

  // Escalation queue of two records per context
  // The last two windows of a basis are timed from the same last round, so every context
  // can commit two unconverged windows within a few hundred cycles at the end of a stream.
  localparam int unsigned EscQueueDepth = 2 * Contexts;

  // Register map
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegCfgBase = 12'h010;
  localparam logic [ApbAddrW-1:0] RegCfgLen = 12'h014;
  localparam logic [ApbAddrW-1:0] RegCfgStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] RegEscBase = 12'h020;
  localparam logic [ApbAddrW-1:0] RegEscSize = 12'h024;
  localparam logic [ApbAddrW-1:0] RegEscProd = 12'h028;
  localparam logic [ApbAddrW-1:0] RegEscCons = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegWatermark = 12'h030;
  localparam logic [ApbAddrW-1:0] RegDeadline = 12'h034;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h038;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegIrqTest = 12'h040;
  localparam logic [ApbAddrW-1:0] RegClkCtrl = 12'h044;
  localparam logic [ApbAddrW-1:0] RegFifoLevel = 12'h048;
  localparam logic [ApbAddrW-1:0] RegLastRound = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegEccLog = 12'h050;
  localparam logic [ApbAddrW-1:0] RegCounterBase = 12'h080;

  // Register bank of block b at RegBlockBase * (b + 1), with the offsets of the
  // global map for CTRL, STATUS, the interrupt registers, FIFO_LEVEL, LAST_ROUND
  // and the block counters
  localparam logic [ApbAddrW-1:0] RegBlockBase = 12'h100;
  localparam int unsigned RegBlockW = 8;

  localparam logic [31:0] BlockId = 32'h4B41_4F42;
  localparam logic [15:0] VersionMajor = 16'h0001;
  localparam logic [15:0] VersionMinor = 16'h0004;
  localparam int unsigned VersionBlocksLsb = 28;
  localparam logic [31:0] BlockVersion = {4'(Blocks), VersionMajor[11:0], VersionMinor};
  localparam logic [FifoLevelW-1:0] WatermarkReset = 7'd48;
  localparam logic [DeadlineW-1:0] DeadlineReset = 16'd3420;

  // Counter slots, in register order from RegCounterBase
  // The global map holds CntEngineActive, CntTotal, CntEccCorr and CntEccUncorr,
  // and every block bank holds the others, with CntEngineActive counting the
  // cycles in which a beat of the block issues (CNT_ENGINE_BLOCK) and CntTotal the
  // block's own running cycles. A slot absent from a map answers with PSLVERR.
  typedef enum logic [4:0] {
    CntRounds,
    CntWindows,
    CntConverged,
    CntUnconverged,
    CntSkipped,
    CntIterations,
    CntLegs,
    CntWatermarkCuts,
    CntDeadlineCuts,
    CntBackpressure,
    CntEngineActive,
    CntTotal,
    CntSramAccess,
    CntEscalations,
    CntEscDrops,
    CntMaxLatency,
    CntForwards,
    CntEccCorr,
    CntEccUncorr,
    CntCorrLegs,
    CntCorrWins
  } counter_e;
  localparam int unsigned Counters = 21;
  localparam int unsigned CounterW = 32;
  localparam logic [Counters-1:0] GlobalCounters = Counters'(
      (1 << CntEngineActive) | (1 << CntTotal) | (1 << CntEccCorr) | (1 << CntEccUncorr));
  localparam logic [Counters-1:0] BlockCounters = Counters'(
      ~((1 << CntEccCorr) | (1 << CntEccUncorr)));

  // Interrupt sources, bit positions in IRQ_STATUS
  typedef enum logic [3:0] {
    IrqCfgDone,
    IrqCfgErr,
    IrqBackpressure,
    IrqOverflow,
    IrqSeqErr,
    IrqDmaErr,
    IrqDrained,
    IrqEscDrop,
    IrqCmdErr,
    IrqEccCorr,
    IrqStoreErr
  } irq_e;
  localparam int unsigned IrqW = 11;

  // Global IRQ_STATUS holds the global causes and, from IrqBlockLsb, one read-only
  // summary bit per block. A block's IRQ_STATUS holds its own causes.
  localparam logic [IrqW-1:0] GlobalIrqs = IrqW'(
      (1 << IrqCfgDone) | (1 << IrqCfgErr) | (1 << IrqDmaErr) | (1 << IrqCmdErr) |
      (1 << IrqEccCorr) | (1 << IrqStoreErr));
  localparam logic [IrqW-1:0] BlockIrqs = IrqW'(
      (1 << IrqBackpressure) | (1 << IrqOverflow) | (1 << IrqSeqErr) | (1 << IrqDrained) |
      (1 << IrqEscDrop) | (1 << IrqCmdErr));
  localparam int unsigned IrqBlockLsb = 16;

  // Block state
  typedef enum logic [1:0] {
    StateIdle,
    StateLoading,
    StateRunning,
    StateDraining
  } block_state_e;

  // Image check codes
  typedef enum logic [4:0] {
    CfgOk,
    CfgErrLength,
    CfgErrMagic,
    CfgErrParam,
    CfgErrSize,
    CfgErrColumn,
    CfgErrShift,
    CfgErrDegree,
    CfgErrConflict,
    CfgErrDuplicate,
    CfgErrPlacement,
    CfgErrEntries,
    CfgErrCrc,
    CfgErrBus,
    CfgErrPartner,
    CfgErrPairing,
    CfgErrGeometry
  } cfg_err_e;

  typedef enum logic {
    ScaleOffset,
    ScaleNormalized
  } scale_mode_e;

  typedef enum logic {
    BasisX,
    BasisZ
  } basis_e;

  // Context and block indices
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [BlockW-1:0] block_t;

  // Read the basis from the low bit alone, so the block bits are unused here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic basis_e ctx_basis(ctx_t ctx);
    return basis_e'(ctx[0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic block_t ctx_block(ctx_t ctx);
    return BlockW'((CtxW + 1)'(ctx) >> 1);
  endfunction

  function automatic ctx_t block_ctx(block_t block, basis_e basis);
    return CtxW'({block, basis});
  endfunction

  // Partner context of correlated mode, the other basis of the same block
  function automatic ctx_t ctx_partner(ctx_t ctx);
    return ctx ^ CtxW'(1);
  endfunction

  // Static configuration
  typedef struct packed {
    logic valid;
    logic offset;
    logic [ColW-1:0] col;
    logic [LaneW-1:0] shift_x;
    logic [LaneW-1:0] shift_y;
    logic merge_next;
  } entry_t;

  typedef entry_t [Rows-1:0][MaxBeats-1:0][Slots-1:0] base_table_t;

  // Partner of a block column in the other basis, correlated mode only
  typedef struct packed {
    logic paired;
    logic [ColW-1:0] col;
  } partner_t;

  typedef struct packed {
    logic [ZW-1:0] z;
    logic [ZW-1:0] l;
    logic [ZW-1:0] m;
    logic [Rows-1:0][BeatCountW-1:0] row_beats;
    logic [Rows-1:0] first_row_mask;
    logic [Cols-1:0] final_col_mask;
    logic [Cols-1:0][SlotW-1:0] col_bank;
    logic [Lanes-1:0][LaneW-1:0] lane_col;
    logic [Lanes-1:0] lane_mask;
    partner_t [Cols-1:0] partner;
  } geom_t;

  typedef struct packed {
    basis_e mem_basis;
    logic [LegW-1:0] leg_limit;
    logic [SolW-1:0] sol_count;
    scale_mode_e scale_mode;
    logic [ScaleW-1:0] scale_param;
    logic [MaxLegs-1:0][CapW-1:0] leg_cap;
    logic [BeatCountW-1:0] max_beats;
    logic corr_mode;
    logic [CapW-1:0] corr_cap;
  } params_t;

  // Table writes from the image loader
  typedef enum logic [1:0] {
    TablePrior,
    TableObs,
    TableStrength
  } table_e;

  typedef struct packed {
    logic valid;
    table_e table_id;
    basis_e basis;
    logic [SetW-1:0] set;
    logic [ColW-1:0] col;
    logic [3:0] word;
    logic last;
    logic [ImageWordW-1:0] data;
  } cfg_write_t;

  // Decoded image word from the image parser to the table checker
  typedef struct packed {
    logic valid;
    logic offset;
    logic [ColW-1:0] col;
    logic [LaneW-1:0] shift_x;
    logic [LaneW-1:0] shift_y;
    logic [SlotW-1:0] slot;
    cfg_err_e error;
  } img_entry_t;

  typedef struct packed {
    logic valid;
    logic [ImageIndexW-1:0] index;
    cfg_err_e error;
    logic base;
    logic last;
    basis_e basis;
    logic [RowW-1:0] row;
    logic [BeatW-1:0] beat;
    img_entry_t [1:0] entry;
  } img_word_t;

  // Engine beat descriptor, indexed by physical slot (bank)
  typedef enum logic [1:0] {
    BeatLayer,
    BeatInject,
    BeatSolve,
    BeatCapture
  } beat_kind_e;

  typedef struct packed {
    logic valid;
    logic [WinRoundW-1:0] round;
    logic [ColW-1:0] col;
    logic [LaneW-1:0] shift_x;
    logic [LaneW-1:0] shift_y;
    logic merge_next;
  } slot_t;

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    beat_kind_e kind;
    logic [LayerW-1:0] layer;
    logic [BeatW-1:0] beat;
    logic first;
    logic last;
    logic iter_first;
    logic iter_last;
    logic iter_tag;
    logic zero_msg;
    logic restart;
    logic [SetW-1:0] set;
    logic fallback;
    logic corr;
    logic [ColW-1:0] col;
    slot_t [Slots-1:0] slot;
  } beat_t;

  // Compressed check message
  typedef struct packed {
    logic [MagW-1:0] min1;
    logic [MagW-1:0] min2;
    logic [EdgeW-1:0] index;
    logic [LayerEdges-1:0] sign;
  } cmsg_t;

  typedef cmsg_t [Lanes-1:0] cmsg_word_t;

  // Window hand-over from kao_window to kao_sched
  typedef struct packed {
    logic [WindowW-1:0] index;
    logic [RoundW-1:0] first_round;
    logic [WinRoundW:0] rounds;
    logic first_window;
    logic final_window;
    logic has_last_round;
    logic [WinRoundW-1:0] last_round;
    logic store_err;
  } window_t;

  // Committed words of one column for the boundary patch and the residual forward
  // All three sums are sent for every window, because whether the window forwards
  // is known only at its release.
  typedef struct packed {
    logic [Lanes-1:0] full;      // rounds 0 to 3
    logic [Lanes-1:0] late;      // rounds 1 to 3
    logic [Lanes-1:0] boundary;  // round 3
  } patch_word_t;

  // Window status flags, in status-beat order
  typedef struct packed {
    logic escalated;
    logic final_window;
    logic skipped;
    logic deadline_cut;
    logic watermark_cut;
    logic unconverged;
    logic converged;
  } win_flags_t;

  // Window result from kao_sched to kao_commit
  typedef struct packed {
    ctx_t ctx;
    window_t window;
    logic [IterW-1:0] iterations;
    logic [LegW-1:0] legs;
    win_flags_t flags;
    logic store_err;
    logic correlated;
    logic debug;
  } win_result_t;

  // Output stream beat kinds (frame TUSER[2:1])
  typedef enum logic [1:0] {
    FrameStatus,
    FrameRound,
    FrameCorrection
  } frame_kind_e;

  // Escalation record header
  typedef struct packed {
    logic [4:0] reserved;
    logic [BlockFieldW-1:0] block;
    logic correlated;
    logic store_err;
    win_flags_t flags;
    logic basis;
    logic [IterW-1:0] iterations;
    logic [LegW-1:0] legs;
    logic [WinRoundW:0] rounds;
    logic [RoundW-1:0] first_round;
    logic [WindowW-1:0] window;
  } esc_header_t;

  // Check-node unit input, one beat in stage StageCnuBeat
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    ctx_t ctx;
    logic [LayerW-1:0] layer;
    logic [BeatW-1:0] beat;
    logic [Slots-1:0] slot_valid;
    logic [Lanes-1:0] lane_mask;
    logic [Lanes-1:0] syndrome;
    logic [Slots-1:0][Lanes-1:0][PostW-1:0] q;
  } cnu_in_t;

  // Check-node unit output, one layer
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic [LayerW-1:0] layer;
    cmsg_word_t msg;
  } cnu_out_t;

  // Read-time parity of one beat, stage StageCnuBeat
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic first;
    logic last;
    logic iter_tag;
    logic [Lanes-1:0] parity;
  } parity_ev_t;

  // Write-back of one beat, stage W
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    beat_kind_e kind;
    logic iter_tag;
    logic iter_last;
    logic flip;
  } write_ev_t;

  // Hard decisions of one pass beat, stage StageInject
  // An injection beat carries them only with fallback set, and then holds the
  // posterior read from the bank, before injection.
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    beat_kind_e kind;
    logic [ColW-1:0] col;
    logic last;
    logic [Slots-1:0][Lanes-1:0] bits;
  } hard_beat_t;

  // Escalation record beat, one window round
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    esc_header_t header;
    logic [DetW-1:0] data;
  } esc_beat_t;

  // Store protection
  // Every SRAM and register-file store keeps its check bits above its data in
  // the same word. SECDED covers segments of at most 64 data bits, and parity
  // covers segments of 64 posterior bits or one check word of messages.
  localparam int unsigned EccSegmentW = 64;
  localparam int unsigned EccAddrW = 12;
  localparam int unsigned EccCountW = 5;

  // Units that report read checks, in the order of the kao_csr input
  // The shared units come first, then the ingress of each block.
  typedef enum logic [2:0] {
    EccPost,
    EccMsg,
    EccRelay,
    EccCommit,
    EccDma
  } ecc_unit_e;
  localparam int unsigned EccShared = 5;
  localparam int unsigned EccUnits = EccShared + Blocks;

  typedef enum logic [3:0] {
    StoreFifo,
    StoreCandidate,
    StoreBest,
    StorePrior,
    StoreStrength,
    StoreObs,
    StorePost,
    StoreLinePost,
    StoreLineMsg,
    StoreMsg,
    StoreCond,
    StoreEscQueue
  } store_e;

  // Read checks of one unit in one cycle, for the counters and the error log
  // Store and address describe one failing read, an uncorrectable one first.
  typedef struct packed {
    logic [EccCountW-1:0] corrected;
    logic [EccCountW-1:0] uncorrectable;
    store_e store;
    logic [CtxFieldW-1:0] ctx;
    logic [EccAddrW-1:0] addr;
  } ecc_report_t;

  // Hamming bits of a SECDED segment, without the overall parity bit
  function automatic int unsigned secded_hamming_bits(int unsigned data_width);
    int unsigned bits = 1;
    while ((1 << bits) < data_width + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // Data bits of one segment of a word
  function automatic int unsigned secded_segment_width(int unsigned data_width,
                                                       int unsigned segment_width,
                                                       int unsigned segment);
    int unsigned low = segment * segment_width;
    return (low + segment_width > data_width) ? data_width - low : segment_width;
  endfunction

  // Position of the check bits of one segment within the word's check field
  function automatic int unsigned secded_check_offset(int unsigned data_width,
                                                      int unsigned segment_width,
                                                      int unsigned segment);
    int unsigned offset = 0;
    for (int unsigned index = 0; index < segment; index++) begin
      offset += secded_hamming_bits(secded_segment_width(data_width, segment_width, index)) + 1;
    end
    return offset;
  endfunction

  // Check bits of a whole word
  function automatic int unsigned secded_check_width(int unsigned data_width,
                                                     int unsigned segment_width);
    int unsigned segments = (data_width + segment_width - 1) / segment_width;
    return secded_check_offset(data_width, segment_width, segments);
  endfunction

  // Code position of a data bit, skipping the powers of two
  function automatic int unsigned secded_position(int unsigned data_bit);
    int unsigned position = 2;
    for (int unsigned index = 0; index <= data_bit; index++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
    end
    return position;
  endfunction

  // Data bits covered by one Hamming bit of a segment
  function automatic logic [EccSegmentW-1:0] secded_mask(int unsigned data_width,
                                                         int unsigned check);
    logic [EccSegmentW-1:0] mask = '0;
    for (int unsigned index = 0; index < data_width; index++) begin
      int unsigned position = secded_position(index);
      mask[index] = 1'((position >> check) & 1);
    end
    return mask;
  endfunction

  // Fixed issue-to-write latency for the image's longest layer
  function automatic logic [WriteLatencyW-1:0] write_latency(logic [BeatCountW-1:0] max_beats);
    return WriteLatencyW'(max_beats) + WriteLatencyW'(DeltaAfterLongest + WriteAfterDelta - 1);
  endfunction

endpackage
