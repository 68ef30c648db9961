// ============================================================================
// gn_pkg.sv : shared configuration, bus structs and command formats
// ============================================================================

package gn_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned num_pu;
    int unsigned array_dim;
    int unsigned vec_lanes;
    int unsigned wfifo_bytes;
    int unsigned abuf_bytes;
    int unsigned accbuf_bytes;
    int unsigned max_outstanding;
    int unsigned burst_bytes;
    int unsigned mesh_width;
    int unsigned ring_bytes;
    int unsigned num_sem;
    int unsigned queue_depth;
    int unsigned max_inflight;
    int unsigned errlog_depth;
    int unsigned max_k;
  } gn_cfg_t;

  // full product: 16 PUs of 32x32
  localparam gn_cfg_t GnCfgFull = '{
      num_pu:          16,
      array_dim:       32,
      vec_lanes:       16,
      wfifo_bytes:     16384,
      abuf_bytes:      65536,
      accbuf_bytes:    65536,
      max_outstanding: 64,
      burst_bytes:     256,
      mesh_width:      4,
      ring_bytes:      16384,
      num_sem:         32,
      queue_depth:     4,
      max_inflight:    16,
      errlog_depth:    16,
      max_k:           16384
  };

  // test build: two full-size PUs
  localparam gn_cfg_t GnCfgDual = '{
      num_pu:          2,
      array_dim:       32,
      vec_lanes:       16,
      wfifo_bytes:     16384,
      abuf_bytes:      65536,
      accbuf_bytes:    65536,
      max_outstanding: 64,
      burst_bytes:     256,
      mesh_width:      2,
      ring_bytes:      16384,
      num_sem:         32,
      queue_depth:     4,
      max_inflight:    16,
      errlog_depth:    16,
      max_k:           16384
  };

  // layout build: two PUs of 8x8
  localparam gn_cfg_t GnCfgLayout = '{
      num_pu:          2,
      array_dim:       8,
      vec_lanes:       16,
      wfifo_bytes:     16384,
      abuf_bytes:      65536,
      accbuf_bytes:    65536,
      max_outstanding: 64,
      burst_bytes:     256,
      mesh_width:      2,
      ring_bytes:      16384,
      num_sem:         32,
      queue_depth:     4,
      max_inflight:    16,
      errlog_depth:    16,
      max_k:           16384
  };

  // ==========================================================================
  // Fixed widths
  // ==========================================================================

  localparam int unsigned MaxPu         = 16;
  localparam int unsigned AxiAddrBits   = 64;
  localparam int unsigned LocalAddrBits = 32;
  localparam int unsigned HbmDataBits   = 512;
  localparam int unsigned HbmStrbBits   = HbmDataBits / 8;
  localparam int unsigned HbmIdBits     = 6;
  localparam int unsigned HostDataBits  = 512;
  localparam int unsigned HostStrbBits  = HostDataBits / 8;
  localparam int unsigned HostIdBits    = 8;
  localparam int unsigned MsiDataBits   = 32;
  localparam int unsigned MsiIdBits     = 4;
  localparam int unsigned ApbAddrBits   = 16;
  localparam int unsigned ApbDataBits   = 32;
  localparam int unsigned LinkDataBits  = 512;
  localparam int unsigned LinkLanes     = 8;
  localparam int unsigned TempCodeBits  = 10;
  localparam int unsigned AccBits       = 52;
  localparam int unsigned LaneBits      = 64;
  localparam int unsigned InflightBits  = 4;
  localparam int unsigned SemIdxBits    = 5;
  localparam int unsigned CmdSlotBytes  = 128;
  localparam int unsigned CplRecBytes   = 32;
  localparam int unsigned BeatBytes     = 64;
  localparam int unsigned BurstBeats    = 4;

  typedef logic [AxiAddrBits-1:0] gn_axi_addr_t;
  typedef logic [LocalAddrBits-1:0] gn_laddr_t;

  // AXI burst and response encodings
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  // ==========================================================================
  // HBM AXI4 manager ports (512-bit, 6-bit ID)
  // ==========================================================================

  typedef struct packed {
    logic [HbmIdBits-1:0] id;
    gn_axi_addr_t         addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } gn_hbm_ax_t;

  typedef struct packed {
    logic [HbmIdBits-1:0]   id;
    logic [HbmDataBits-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } gn_hbm_r_t;

  typedef struct packed {
    logic [HbmDataBits-1:0] data;
    logic [HbmStrbBits-1:0] strb;
    logic                   last;
  } gn_hbm_w_t;

  typedef struct packed {
    logic [HbmIdBits-1:0] id;
    logic [1:0]           resp;
  } gn_hbm_b_t;

  typedef struct packed {
    gn_hbm_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } gn_hbm_rd_req_t;

  typedef struct packed {
    logic      ar_ready;
    gn_hbm_r_t r;
    logic      r_valid;
  } gn_hbm_rd_rsp_t;

  typedef struct packed {
    gn_hbm_ax_t aw;
    logic       aw_valid;
    gn_hbm_w_t  w;
    logic       w_valid;
    logic       b_ready;
  } gn_hbm_wr_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    gn_hbm_b_t b;
    logic      b_valid;
  } gn_hbm_wr_rsp_t;

  // ==========================================================================
  // Host AXI4 subordinate port (512-bit, 8-bit ID)
  // ==========================================================================

  typedef struct packed {
    logic [HostIdBits-1:0] id;
    gn_axi_addr_t          addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } gn_host_ax_t;

  typedef struct packed {
    logic [HostDataBits-1:0] data;
    logic [HostStrbBits-1:0] strb;
    logic                    last;
  } gn_host_w_t;

  typedef struct packed {
    logic [HostIdBits-1:0] id;
    logic [1:0]            resp;
  } gn_host_b_t;

  typedef struct packed {
    logic [HostIdBits-1:0]   id;
    logic [HostDataBits-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } gn_host_r_t;

  typedef struct packed {
    gn_host_ax_t aw;
    logic        aw_valid;
    gn_host_w_t  w;
    logic        w_valid;
    logic        b_ready;
    gn_host_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } gn_host_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    gn_host_b_t b;
    logic       b_valid;
    logic       ar_ready;
    gn_host_r_t r;
    logic       r_valid;
  } gn_host_rsp_t;

  // ==========================================================================
  // MSI AXI4 manager port (write only, 32-bit)
  // ==========================================================================

  typedef struct packed {
    logic [MsiIdBits-1:0] id;
    gn_axi_addr_t         addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } gn_msi_ax_t;

  typedef struct packed {
    logic [MsiDataBits-1:0]   data;
    logic [MsiDataBits/8-1:0] strb;
    logic                     last;
  } gn_msi_w_t;

  typedef struct packed {
    logic [MsiIdBits-1:0] id;
    logic [1:0]           resp;
  } gn_msi_b_t;

  typedef struct packed {
    gn_msi_ax_t aw;
    logic       aw_valid;
    gn_msi_w_t  w;
    logic       w_valid;
    logic       b_ready;
  } gn_msi_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    gn_msi_b_t b;
    logic      b_valid;
  } gn_msi_rsp_t;

  // ==========================================================================
  // APB4 subordinate port
  // ==========================================================================

  typedef struct packed {
    logic [ApbAddrBits-1:0]   paddr;
    logic                     psel;
    logic                     penable;
    logic                     pwrite;
    logic [ApbDataBits-1:0]   pwdata;
    logic [ApbDataBits/8-1:0] pstrb;
    logic [2:0]               pprot;
  } gn_apb_req_t;

  typedef struct packed {
    logic                   pready;
    logic [ApbDataBits-1:0] prdata;
    logic                   pslverr;
  } gn_apb_rsp_t;

  // ==========================================================================
  // Temperature sensor input
  // ==========================================================================

  typedef struct packed {
    logic                    valid;
    logic [TempCodeBits-1:0] code;
  } gn_temp_t;

  localparam int unsigned ThermSetBits  = 11;
  localparam int unsigned ThermDutyBits = 5;
  localparam int unsigned ThermWindow   = 16;
  localparam int unsigned ThermAllow    = 4;

  typedef struct packed {
    logic [TempCodeBits-1:0] release_code;
    logic [ThermSetBits-1:0] set_code;
  } gn_therm_level_t;

  typedef struct packed {
    gn_therm_level_t          warn;
    gn_therm_level_t          throttle;
    gn_therm_level_t          critical;
    logic [ThermDutyBits-1:0] duty;
  } gn_therm_cfg_t;

  typedef struct packed {
    logic warn;
    logic throttle;
    logic critical;
  } gn_therm_flags_t;

  typedef struct packed {
    gn_therm_flags_t         flags;
    logic                    change;
    logic                    seen;
    logic [TempCodeBits-1:0] code;
  } gn_therm_state_t;

  // ==========================================================================
  // Link flits and router roles (credit flow, one credit per flit)
  // ==========================================================================

  localparam int unsigned LinkCreditDepth = 8;
  localparam int unsigned LinkStreams     = 3;
  localparam int unsigned LinkBlockBits   = 4;
  localparam int unsigned LinkCommitBits  = 3;

  typedef enum logic [2:0] {
    LinkOpData   = 3'd0,
    LinkOpReduce = 3'd1,
    LinkOpBcast  = 3'd2,
    LinkOpShift  = 3'd3
  } gn_link_op_e;

  // lane i is data[64*i +: 64], byte 8*i of the 64-byte beat
  typedef struct packed {
    gn_link_op_e             op;
    logic                    epoch;
    logic                    stream;
    logic [LinkLanes-1:0]    lane_mask;
    logic                    last;
    logic                    poison;
    logic [LinkDataBits-1:0] data;
  } gn_link_flit_t;

  typedef struct packed {
    gn_link_flit_t flit;
    logic          valid;
  } gn_link_req_t;

  typedef struct packed {logic credit;} gn_link_rsp_t;

  typedef enum logic [2:0] {
    LinkPortNone  = 3'd0,
    LinkPortNorth = 3'd1,
    LinkPortEast  = 3'd2,
    LinkPortSouth = 3'd3,
    LinkPortWest  = 3'd4
  } gn_link_port_e;

  typedef enum logic [2:0] {
    LinkRoleIdle    = 3'd0,
    LinkRoleSource  = 3'd1,
    LinkRoleForward = 3'd2,
    LinkRoleAdd     = 3'd3,
    LinkRoleCopy    = 3'd4,
    LinkRoleSink    = 3'd5,
    LinkRoleAddSink = 3'd6,
    LinkRoleLoop    = 3'd7
  } gn_link_role_e;

  // one stream through a router, ended by its blocks-th last flit
  typedef struct packed {
    gn_link_role_e            role;
    gn_link_port_e            in_port;
    gn_link_port_e            out_port;
    logic [LinkBlockBits-1:0] blocks;
  } gn_link_stream_t;

  // router roles of one collective, loaded at its commit; the flit epoch is
  // commit[0]
  typedef struct packed {
    gn_link_op_e                       op;
    logic [LinkCommitBits-1:0]         commit;
    gn_link_stream_t [LinkStreams-1:0] stream;
  } gn_link_cfg_t;

  // ==========================================================================
  // Command encodings
  // ==========================================================================

  typedef enum logic [7:0] {
    OpNop       = 8'h00,
    OpGemm      = 8'h01,
    OpAttention = 8'h02,
    OpVector    = 8'h03,
    OpReduce    = 8'h04,
    OpBroadcast = 8'h05,
    OpShift     = 8'h06,
    OpMoe       = 8'h07,
    OpBarrier   = 8'h08,
    OpSemaphore = 8'h09
  } gn_opcode_e;

  typedef enum logic [1:0] {
    DtInt8   = 2'd0,
    DtFp8E4m3 = 2'd1
  } gn_dtype_e;

  typedef enum logic [1:0] {
    OfmtFp32 = 2'd0,
    OfmtBf16 = 2'd1,
    OfmtFp8  = 2'd2,
    OfmtInt8 = 2'd3
  } gn_ofmt_e;

  typedef enum logic [1:0] {
    DfAuto = 2'd0,
    DfOs   = 2'd1,
    DfIs   = 2'd2
  } gn_dataflow_e;

  typedef enum logic [2:0] {
    PolAuto   = 3'd0,
    PolSingle = 3'd1,
    PolOsS    = 3'd2,
    PolIsS    = 3'd3,
    PolOsSt   = 3'd4,
    PolIsSt   = 3'd5
  } gn_policy_e;

  // logical array shape, rows = dim/4, dim/2 or dim
  typedef enum logic [1:0] {
    ShapeQuarter = 2'd0,
    ShapeHalf    = 2'd1,
    ShapeFull    = 2'd2
  } gn_shape_e;

  typedef enum logic [1:0] {
    SemAdd  = 2'd0,
    SemWait = 2'd1
  } gn_sem_op_e;

  typedef enum logic [2:0] {
    StatusOk          = 3'd0,
    StatusFailed      = 3'd1,
    StatusAborted     = 3'd2,
    StatusUnsupported = 3'd3
  } gn_status_e;

  typedef enum logic [7:0] {
    ErrNone        = 8'h00,
    ErrRdSlverr    = 8'h01,
    ErrRdDecerr    = 8'h02,
    ErrWrSlverr    = 8'h03,
    ErrWrDecerr    = 8'h04,
    ErrEccUncorr   = 8'h05,
    ErrIllegalCmd  = 8'h06,
    ErrWatchdog    = 8'h07,
    ErrThermalCrit = 8'h08,
    ErrLinkPoison  = 8'h09,
    ErrMsiWrite    = 8'h0A
  } gn_err_e;

  // ==========================================================================
  // Command slot (128 bytes, little endian, word w at byte 8*w)
  // ==========================================================================

  // word 0
  typedef struct packed {
    logic [10:0]           rsvd53;
    gn_policy_e            policy;
    gn_dataflow_e          dataflow;
    logic [MaxPu-1:0]      pu_mask;
    logic [2:0]            rsvd29;
    logic [SemIdxBits-1:0] sem_signal_idx;
    logic [2:0]            rsvd21;
    logic [SemIdxBits-1:0] sem_wait_idx;
    logic [4:0]            rsvd11;
    logic                  sem_signal_en;
    logic                  sem_wait_en;
    logic                  irq;
    gn_opcode_e            opcode;
  } gn_cmd_hdr_t;

  // word 2
  typedef struct packed {
    logic [31:0] sem_signal_amount;
    logic [31:0] sem_wait_value;
  } gn_cmd_sem_t;

  // GEMM word 3
  typedef struct packed {
    logic [31:0] n;
    logic [15:0] k;
    logic [15:0] m;
  } gn_gemm_dims_t;

  // GEMM word 4
  typedef struct packed {
    logic [31:0] x_scale;
    logic [20:0] rsvd11;
    logic        x_gather;
    logic        residual_bf16;
    logic        residual_en;
    logic [1:0]  rsvd6;
    gn_ofmt_e    out_fmt;
    logic [1:0]  rsvd2;
    gn_dtype_e   dtype;
  } gn_gemm_mode_t;

  // SEMAPHORE body, word 3
  typedef struct packed {
    logic [20:0]           rsvd43;
    logic [SemIdxBits-1:0] idx;
    logic [3:0]            rsvd34;
    gn_sem_op_e            op;
    logic [31:0]           value;
  } gn_sem_body_t;

  // word offsets inside a slot
  localparam int unsigned SlotWordHdr      = 0;
  localparam int unsigned SlotWordTag      = 1;
  localparam int unsigned SlotWordSem      = 2;
  localparam int unsigned GemmWordDims     = 3;
  localparam int unsigned GemmWordMode     = 4;
  localparam int unsigned GemmWordXAddr    = 5;
  localparam int unsigned GemmWordWAddr    = 6;
  localparam int unsigned GemmWordWsAddr   = 7;
  localparam int unsigned GemmWordRAddr    = 8;
  localparam int unsigned GemmWordYAddr    = 9;
  localparam int unsigned GemmWordStrides  = 10;
  localparam int unsigned GemmWordRStride  = 11;
  localparam int unsigned SemWordBody      = 3;

  // ==========================================================================
  // Completion record (32 bytes) and error record
  // ==========================================================================

  typedef struct packed {
    logic [63:0] err_addr;
    logic [31:0] cycles;
    logic [15:0] rsvd18;
    logic [15:0] err_pu_mask;
    logic [7:0]  rsvd15;
    gn_err_e     err_code;
    logic        phase;
    logic [3:0]  rsvd_flags;
    gn_status_e  status;
    gn_opcode_e  opcode;
    logic [31:0] seq;
    logic [63:0] tag;
  } gn_cpl_rec_t;

  typedef struct packed {
    logic [63:0] addr;
    logic [31:0] seq;
    logic [7:0]  rsvd;
    logic [7:0]  pu;
    gn_opcode_e  opcode;
    gn_err_e     code;
  } gn_err_rec_t;

  // ==========================================================================
  // Work items and PU events
  // ==========================================================================

  typedef struct packed {
    gn_dtype_e    dtype;
    gn_ofmt_e     out_fmt;
    logic         residual_en;
    logic         residual_bf16;
    logic         gather;
    logic [15:0]  m;
    logic [15:0]  k;
    logic [31:0]  n;
    logic [31:0]  x_scale;
    logic [31:0]  out_scale;
    gn_laddr_t    x_addr;
    gn_laddr_t    w_addr;
    gn_laddr_t    ws_addr;
    gn_laddr_t    r_addr;
    gn_laddr_t    y_addr;
    logic [31:0]  x_stride;
    logic [31:0]  y_stride;
    logic [31:0]  r_stride;
  } gn_gemm_t;

  // collective part of a work item, zero for other commands
  typedef struct packed {
    gn_link_cfg_t link;
    logic         member;
    logic         root;
    logic [15:0]  rows;
    logic [15:0]  width;
    logic [3:0]   steps;
    gn_dtype_e    dtype;
    logic [2:0]   out_fmt;
    logic [31:0]  scale;
    logic [31:0]  out_scale;
    gn_laddr_t    src_addr;
    gn_laddr_t    dst_addr;
    logic [31:0]  src_stride;
    logic [31:0]  dst_stride;
    logic [31:0]  dst_step;
  } gn_coll_t;

  // VECTOR operator codes and element formats
  typedef enum logic [7:0] {
    VopSoftmax      = 8'h01,
    VopSoftmaxBlock = 8'h02,
    VopRmsnorm      = 8'h03,
    VopLayernorm    = 8'h04,
    VopSilu         = 8'h05,
    VopGelu         = 8'h06,
    VopRotary       = 8'h07,
    VopDequant      = 8'h08,
    VopRequant      = 8'h09,
    VopAdd          = 8'h0A,
    VopMul          = 8'h0B,
    VopTopk         = 8'h0C
  } gn_vop_e;

  typedef enum logic [1:0] {
    VfmtFp32 = 2'd0,
    VfmtBf16 = 2'd1,
    VfmtFp8  = 2'd2,
    VfmtInt8 = 2'd3
  } gn_vfmt_e;

  typedef enum logic [1:0] {
    VactNone = 2'd0,
    VactSilu = 2'd1,
    VactGelu = 2'd2
  } gn_vact_e;

  // Y_LAYOUT, the placement of a KV cache entry
  typedef enum logic [1:0] {
    YLayoutRows     = 2'd0,
    YLayoutColumn   = 2'd1,
    YLayoutPieces   = 2'd2,
    YLayoutReserved = 2'd3
  } gn_ylayout_e;

  // VECTOR part of a work item, the decoded body, zero for other commands
  typedef struct packed {
    gn_vop_e      op;
    gn_vfmt_e     in_fmt;
    gn_vfmt_e     in2_fmt;
    gn_vfmt_e     out_fmt;
    gn_vact_e     act;
    logic         len_en;
    logic         chan_en;
    logic         topk_all;
    logic [3:0]   topk_k;
    gn_ylayout_e  y_layout;
    logic [15:0]  rows;
    logic [15:0]  cols;
    logic [15:0]  head_dim;
    logic [31:0]  scale;
    logic [31:0]  eps;
    logic [31:0]  out_scale;
    gn_laddr_t    x_addr;
    gn_laddr_t    x2_addr;
    gn_laddr_t    y_addr;
    gn_laddr_t    p_addr;
    gn_laddr_t    b_addr;
    gn_laddr_t    len_addr;
    gn_laddr_t    aux_addr;
    logic [31:0]  x_stride;
    logic [31:0]  x2_stride;
    logic [31:0]  y_stride;
  } gn_vec_t;

  typedef struct packed {
    logic [InflightBits-1:0] cmd_id;
    logic [31:0]             seq;
    gn_opcode_e              opcode;
    gn_dataflow_e            dataflow;
    gn_gemm_t                gemm;
    gn_coll_t                coll;
    gn_vec_t                 vec;
  } gn_work_t;

  typedef struct packed {
    logic [InflightBits-1:0] cmd_id;
    logic                    error;
    gn_err_e                 err_code;
    logic                    unsupported;
    logic                    cancelled;
    gn_laddr_t               err_addr;
  } gn_pu_evt_t;

  typedef struct packed {
    logic       busy;
    logic [1:0] rd_beat;
    logic [6:0] wr_bytes;
    logic       step;
    logic       stall_weight;
    logic       stall_result;
    logic       item_done;
    logic       throttle;
    logic       critical;
    logic [6:0] ecc_corrected;
  } gn_pu_perf_t;

  // ==========================================================================
  // Array step and result sideband
  // ==========================================================================

  typedef struct packed {
    gn_shape_e   shape;
    logic        is_mode;
    logic        fp8;
    logic        first;
    logic        last;
    logic [15:0] tag;
  } gn_step_ctl_t;

  typedef struct packed {
    logic        is_mode;
    logic [5:0]  row;
    logic [7:0]  col_base;
    logic [15:0] tag;
  } gn_res_ctl_t;

  // ==========================================================================
  // Stream descriptors (sequencer to DMA)
  // ==========================================================================

  typedef enum logic {
    RdClassWeight   = 1'b0,
    RdClassReserved = 1'b1
  } gn_rd_class_e;

  typedef enum logic {
    LandAbuf   = 1'b0,
    LandAccbuf = 1'b1
  } gn_land_e;

  localparam int unsigned DescDims     = 4;
  localparam int unsigned BufAddrBits  = 16;

  // dim 0 is a contiguous run of count[0] bytes, dims 1..3 repeat it
  typedef struct packed {
    gn_laddr_t                          base;
    logic [DescDims-1:0][15:0]          count;
    logic [DescDims-1:0][31:0]          stride;
    gn_rd_class_e                       cls;
    logic [2:0]                         rot_step;
    gn_land_e                           dest;
    logic [BufAddrBits-1:0]             land_base;
    logic [DescDims-1:0][BufAddrBits-1:0] land_stride;
    logic                               last;
  } gn_rd_desc_t;

  // a REDUCE row is eight bytes for each of up to 65,535 columns
  localparam int unsigned CollRowBytesBits = 19;

  // collective block read, one or two flit streams (PU to DMA)
  typedef struct packed {
    gn_laddr_t                   base;
    logic [15:0]                 rows;
    logic [CollRowBytesBits-1:0] row_bytes;
    logic [31:0]                 stride;
    logic                        split;
  } gn_coll_rd_t;

  // one contiguous piece of results for the write coalescer
  typedef struct packed {
    gn_laddr_t              addr;
    logic [6:0]             nbytes;
    logic [HbmDataBits-1:0] data;
    logic                   last;
  } gn_wr_piece_t;

  // ==========================================================================
  // Register map (APB byte offsets)
  // ==========================================================================

  localparam logic [ApbAddrBits-1:0] RegId           = 16'h0000;
  localparam logic [ApbAddrBits-1:0] RegVersion      = 16'h0004;
  localparam logic [ApbAddrBits-1:0] RegConfig       = 16'h0008;
  localparam logic [ApbAddrBits-1:0] RegCtrl         = 16'h0010;
  localparam logic [ApbAddrBits-1:0] RegStatus       = 16'h0014;
  localparam logic [ApbAddrBits-1:0] RegCmdBase      = 16'h0020;
  localparam logic [ApbAddrBits-1:0] RegCmdSize      = 16'h0024;
  localparam logic [ApbAddrBits-1:0] RegCmdTail      = 16'h0028;
  localparam logic [ApbAddrBits-1:0] RegCmdHead      = 16'h002C;
  localparam logic [ApbAddrBits-1:0] RegCplBase      = 16'h0030;
  localparam logic [ApbAddrBits-1:0] RegCplSize      = 16'h0034;
  localparam logic [ApbAddrBits-1:0] RegCplTail      = 16'h0038;
  localparam logic [ApbAddrBits-1:0] RegCplHead      = 16'h003C;
  localparam logic [ApbAddrBits-1:0] RegMsiAddrLo    = 16'h0040;
  localparam logic [ApbAddrBits-1:0] RegMsiAddrHi    = 16'h0044;
  localparam logic [ApbAddrBits-1:0] RegMsiData      = 16'h0048;
  localparam logic [ApbAddrBits-1:0] RegIrqStatus    = 16'h0050;
  localparam logic [ApbAddrBits-1:0] RegIrqMask      = 16'h0054;
  localparam logic [ApbAddrBits-1:0] RegIrqCoalCount = 16'h0058;
  localparam logic [ApbAddrBits-1:0] RegIrqCoalTimer = 16'h005C;
  localparam logic [ApbAddrBits-1:0] RegWatchdog     = 16'h0060;
  localparam logic [ApbAddrBits-1:0] RegErrCount     = 16'h0070;
  localparam logic [ApbAddrBits-1:0] RegErrOverflow  = 16'h0074;
  localparam logic [ApbAddrBits-1:0] RegErrPop       = 16'h0078;
  localparam logic [ApbAddrBits-1:0] RegErrRec0      = 16'h0080;
  localparam logic [ApbAddrBits-1:0] RegErrRec1      = 16'h0084;
  localparam logic [ApbAddrBits-1:0] RegErrRec2      = 16'h0088;
  localparam logic [ApbAddrBits-1:0] RegErrRec3      = 16'h008C;
  localparam logic [ApbAddrBits-1:0] RegEccCorrected = 16'h0090;
  localparam logic [ApbAddrBits-1:0] RegThermWarn    = 16'h00A0;
  localparam logic [ApbAddrBits-1:0] RegThermThrot   = 16'h00A4;
  localparam logic [ApbAddrBits-1:0] RegThermCrit    = 16'h00A8;
  localparam logic [ApbAddrBits-1:0] RegThermDuty    = 16'h00AC;
  localparam logic [ApbAddrBits-1:0] RegThermWarnSt  = 16'h00B0;
  localparam logic [ApbAddrBits-1:0] RegThermThrotSt = 16'h00B4;
  localparam logic [ApbAddrBits-1:0] RegThermCritSt  = 16'h00B8;
  localparam logic [ApbAddrBits-1:0] RegThermCode    = 16'h00C0;
  localparam logic [ApbAddrBits-1:0] RegSemBase      = 16'h0100;
  localparam logic [ApbAddrBits-1:0] RegPerfBase     = 16'h0400;

  localparam logic [31:0] GnIdValue      = 32'h474E_4D50;
  localparam logic [31:0] GnVersionValue = 32'h0001_0200;

  // control register bits
  localparam int unsigned CtrlEnable     = 0;
  localparam int unsigned CtrlHalt       = 1;
  localparam int unsigned CtrlEngReset   = 2;
  localparam int unsigned CtrlClearError = 3;

  // status register bits
  localparam int unsigned StatusBusy     = 0;
  localparam int unsigned StatusErrHalt  = 1;
  localparam int unsigned StatusEngReset = 2;
  localparam int unsigned StatusIdle     = 3;

  // interrupt causes
  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqError      = 1;
  localparam int unsigned IrqThermal    = 2;
  localparam int unsigned IrqMsiError   = 3;
  localparam int unsigned IrqCplFull    = 4;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // sparse counter numbering: 0 to 1 + 4P, 120 to 123, 128 to 127 + 4P
  localparam int unsigned PerfIndexBits = 8;
  localparam int unsigned PerfBlockBase = 120;
  localparam int unsigned PerfBlockCount = 4;
  localparam int unsigned PerfPuBase = 128;

  function automatic int unsigned perf_index_end(input int unsigned num_pu);
    return PerfPuBase + 4 * num_pu;
  endfunction

  function automatic logic perf_mapped(input logic [PerfIndexBits-1:0] index,
                                       input int unsigned num_pu);
    return (32'(index) < 2 + 4 * num_pu)
        || (32'(index) >= PerfBlockBase && 32'(index) < PerfBlockBase + PerfBlockCount)
        || (32'(index) >= PerfPuBase && 32'(index) < PerfPuBase + 4 * num_pu);
  endfunction

  function automatic int unsigned shape_rows(input int unsigned dim, input gn_shape_e shape);
    case (shape)
      ShapeQuarter: return dim / 4;
      ShapeHalf:    return dim / 2;
      default:      return dim;
    endcase
  endfunction

endpackage
