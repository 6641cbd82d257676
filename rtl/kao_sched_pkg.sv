// Layer sequencer definitions

package kao_sched_pkg;
  import kao_pkg::*;

  localparam int unsigned UnitBeatW = ColW;
  localparam int unsigned IterCountW = CapW + 1;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseInject,
    PhaseLayers,
    PhasePass,
    PhaseWaitDone,
    PhaseResult,
    PhaseDeliver,
    PhasePartner
  } phase_e;

  // Decode state of one context
  typedef struct packed {
    phase_e phase;
    window_t window;
    logic [Layers-1:0] active;
    logic [LayerW-1:0] first_step;
    logic [LayerW-1:0] step;
    logic [LegW-1:0] legs;
    logic [SolW-1:0] solutions;
    logic [IterW-1:0] iterations;
    logic [IterCountW-1:0] issued;
    logic [IterCountW-1:0] verdicts;
    logic converged;
    logic halted;
    logic cut_deadline;
    logic cut_watermark;
    logic capture;
    logic [ScoreW-1:0] last_score;
    logic fallback;
    logic [ScoreW-1:0] fallback_score;
    logic fallback_next;
    logic corr;
    logic delivered;
    logic token;
    logic correlated;
    logic wait_cut;
    win_flags_t flags;
  } context_t;

  // Layer or pass being issued
  typedef struct packed {
    logic active;
    ctx_t ctx;
    beat_kind_e kind;
    logic [RowW-1:0] row;
    logic [WinRoundW-1:0] round;
    logic [UnitBeatW-1:0] beat;
    logic [UnitBeatW-1:0] last_beat;
    logic iter_first;
    logic iter_last;
    logic iter_tag;
    logic zero_msg;
    logic restart;
    logic [SetW-1:0] set;
    logic fallback;
    logic corr;
  } unit_t;

  // Map walk steps 0 to 7 to rounds 0, 2, 4, 6, 1, 3, 5, 7
  function automatic logic [WinRoundW-1:0] step_round(logic [WinRoundW-1:0] round_step);
    return {round_step[1:0], round_step[2]};
  endfunction

  function automatic logic [RowW-1:0] step_row(logic [LayerW-1:0] step);
    return step[LayerW-1];
  endfunction

endpackage
