// ============================================================================
// gn_cmd_pkg.sv : command processor internal types
// ============================================================================

package gn_cmd_pkg;

  import gn_pkg::*;

  localparam int unsigned EntryBits = InflightBits;
  localparam int unsigned Entries = 1 << EntryBits;
  localparam logic [7:0] PuNone = 8'hFF;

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
    KindIllegal
  } gn_cmd_kind_e;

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
  } gn_cmd_dec_t;

  // ==========================================================================
  // PU events gathered per in-flight entry
  // ==========================================================================

  typedef struct packed {
    logic [MaxPu-1:0] hits;
    logic [MaxPu-1:0] errors;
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
    logic                  valid;
    logic                  running;
    logic [MaxPu-1:0]      pus;
    logic [MaxPu-1:0]      pending;
    gn_opcode_e            opcode;
    logic                  irq;
    logic [63:0]           tag;
    logic [31:0]           seq;
    logic                  signal_en;
    logic [SemIdxBits-1:0] signal_idx;
    logic [31:0]           signal_amount;
    gn_status_e            status;
    gn_err_e               err_code;
    logic [MaxPu-1:0]      err_pu_mask;
    gn_laddr_t             err_addr;
    logic                  fail;
    logic [7:0]            fail_pu;
    logic [31:0]           cycles;
    logic [31:0]           watchdog;
  } gn_cmd_entry_t;

endpackage
