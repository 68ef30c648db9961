// ============================================================================
// gn_cmd_pkg.sv : command processor internal types
// ============================================================================

package gn_cmd_pkg;

  import gn_pkg::*;

  localparam int unsigned EntryBits = InflightBits;
  localparam int unsigned Entries = 1 << EntryBits;
  localparam logic [7:0] PuNone = 8'hFF;
  localparam int unsigned GemmWordRoot = 12;

  // ==========================================================================
  // Decoded command
  // ==========================================================================

  typedef enum logic [2:0] {
    KindNop,
    KindWork,
    KindBarrier,
    KindSemAdd,
    KindSemWait,
    KindUnsupported,
    KindIllegal,
    KindColl
  } gn_cmd_kind_e;

  // engine reset sequence
  typedef enum logic [1:0] {
    EngIdle,
    EngCancel,
    EngDrain,
    EngClear
  } gn_eng_state_e;

  // ==========================================================================
  // Collective plan, the inputs of the per-PU router streams
  // ==========================================================================

  typedef struct packed {
    logic [MaxPu-1:0] members;
    logic [MaxPu-1:0] ring;
    logic [3:0]       root;
    logic [3:0]       root_pos;
    logic             single;
    logic [1:0]       halves;
    logic [1:0]       topo;
    logic             dir;
  } gn_coll_plan_t;

  typedef struct packed {
    gn_cmd_kind_e          kind;
    gn_err_e               err_code;
    gn_opcode_e            opcode;
    logic                  irq;
    logic [63:0]           tag;
    logic                  wait_en;
    logic [SemIdxBits-1:0] wait_idx;
    logic [31:0]           wait_value;
    logic                  signal_en;
    logic [SemIdxBits-1:0] signal_idx;
    logic [31:0]           signal_amount;
    logic [MaxPu-1:0]      pu_set;
    logic [SemIdxBits-1:0] sem_idx;
    logic [31:0]           sem_value;
    gn_dataflow_e          dataflow;
    gn_gemm_t              gemm;
    gn_coll_t              coll;
    gn_coll_plan_t         plan;
    gn_vec_t               vec;
  } gn_cmd_dec_t;

  // ==========================================================================
  // PU events gathered per in-flight entry
  // ==========================================================================

  typedef struct packed {
    logic [MaxPu-1:0] hits;
    logic [MaxPu-1:0] errors;
    logic [MaxPu-1:0] poisons;
    logic             unsupported;
    logic             cancelled;
    gn_err_e          err_code;
    logic [7:0]       err_pu;
    gn_laddr_t        err_addr;
  } gn_cmd_evt_t;

  // ==========================================================================
  // In-flight table entry
  // ==========================================================================

  typedef struct packed {
    logic                      valid;
    logic                      running;
    logic [MaxPu-1:0]          pus;
    logic [MaxPu-1:0]          pending;
    gn_opcode_e                opcode;
    logic                      irq;
    logic [63:0]               tag;
    logic [31:0]               seq;
    logic                      signal_en;
    logic [SemIdxBits-1:0]     signal_idx;
    logic [31:0]               signal_amount;
    gn_status_e                status;
    gn_err_e                   err_code;
    logic [MaxPu-1:0]          err_pu_mask;
    logic [MaxPu-1:0]          poison_pu_mask;
    gn_laddr_t                 err_addr;
    logic                      fail;
    logic [7:0]                fail_pu;
    logic [31:0]               cycles;
    logic [31:0]               watchdog;
    logic                      coll;
    logic                      gather;
    logic [MaxPu-1:0]          members;
    logic                      committed;
    logic [LinkCommitBits-1:0] commit;
    logic [MaxPu-1:0]          reached;
    logic [1:0]                err_rank;
    logic                      wd_fired;
    logic                      late;
  } gn_cmd_entry_t;

  // error ranks of a collective, lowest wins
  localparam logic [1:0] RankPu = 2'd0;
  localparam logic [1:0] RankWatchdog = 2'd1;
  localparam logic [1:0] RankPoison = 2'd2;
  localparam logic [1:0] RankNone = 2'd3;

  // ==========================================================================
  // Chain of the mesh
  // ==========================================================================

  // PU at a chain position: row 0 left to right, a snake over columns 1 and
  // up of the other rows, then column 0 back up. It gives the chain of the
  // specification for 4x4 and for one row of two, and 0-1-3-2 for the 2x2
  // mesh of the control testbench.
  function automatic int unsigned chain_pu(input int unsigned num_pu, input int unsigned width,
                                           input int unsigned position);
    int unsigned rows;
    int unsigned rest;
    int unsigned span;
    int unsigned row;
    int unsigned offset;
    rows = num_pu / width;
    span = width - 1;
    if (rows == 1 || position < width) return position;
    rest = position - width;
    if (rest < (rows - 1) * span) begin
      row    = 1 + rest / span;
      offset = rest % span;
      return row * width + ((row % 2 == 1) ? width - 1 - offset : 1 + offset);
    end
    rest = rest - (rows - 1) * span;
    return (rows - 1 - rest) * width;
  endfunction

  function automatic int unsigned chain_pos(input int unsigned num_pu, input int unsigned width,
                                            input int unsigned pu);
    for (int unsigned position = 0; position < num_pu; position++) begin
      if (chain_pu(num_pu, width, position) == pu) return position;
    end
    return 0;
  endfunction

  // link port of a PU towards a mesh neighbour
  function automatic gn_link_port_e port_to(input int unsigned width, input int unsigned from,
                                            input int unsigned to);
    if (to == from + 1 && to / width == from / width) return LinkPortEast;
    if (to + 1 == from && to / width == from / width) return LinkPortWest;
    if (to == from + width) return LinkPortSouth;
    if (to + width == from) return LinkPortNorth;
    return LinkPortNone;
  endfunction


endpackage
