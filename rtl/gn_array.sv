// ============================================================================
// gn_array.sv : reconfigurable systolic array with step-aligned ports
// ============================================================================

module gn_array
  import gn_pkg::*;
#(
    parameter gn_pkg::gn_cfg_t Cfg        = gn_pkg::GnCfgFull,
    parameter type             step_ctl_t = gn_pkg::gn_step_ctl_t,
    parameter type             res_ctl_t  = gn_pkg::gn_res_ctl_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // steps
    input  logic                                   step_valid_i,
    output logic                                   step_ready_o,
    input  logic                                   open_next_i,
    input  step_ctl_t                              step_ctl_i,
    input  logic      [     4*Cfg.array_dim*8-1:0] w_i,
    input  logic      [       Cfg.array_dim*8-1:0] a_i,
    // stationary load
    input  logic                                   stat_valid_i,
    output logic                                   stat_ready_o,
    input  logic      [       Cfg.array_dim*8-1:0] stat_i,
    // results
    output logic                                   res_valid_o,
    input  logic                                   res_ready_i,
    output res_ctl_t                               res_ctl_o,
    output logic      [Cfg.array_dim*LaneBits-1:0] res_o,
    output logic      [         Cfg.array_dim-1:0] res_mask_o,
    output logic                                   idle_o
);

  localparam int unsigned Dim = Cfg.array_dim;
  localparam int unsigned Quarter = Dim / 4;
  localparam int unsigned Half = Dim / 2;
  localparam int unsigned MaxGroups = 4;
  localparam int unsigned ByteBits = 8;
  localparam int unsigned LineLen = 2 * Dim + 3;
  localparam int unsigned ResultTap = 2 * Dim + 2;
  localparam int unsigned RowBits = $clog2(Dim);
  localparam int unsigned TagBits = 16;
  localparam int unsigned ColBits = 8;

  // cycles from accept until a swap or a whole step has cleared the array
  localparam int unsigned SwapClear = 2 * Dim;
  localparam int unsigned PipeClear = 2 * Dim + 4;
  localparam int unsigned GapBits = $clog2(PipeClear + 1);

  typedef logic [GapBits-1:0] gap_t;
  typedef logic signed [AccBits-1:0] acc_t;
  typedef logic [Dim-1:0][LaneBits-1:0] lanes_t;

  typedef logic [MaxGroups*Dim-1:0][ByteBits-1:0] weights_t;
  typedef logic [Dim-1:0][ByteBits-1:0] bytes_t;

  // ==========================================================================
  // Step skid
  // ==========================================================================

  // The handshake outputs come from flops. A step that the spacing rules hold
  // waits in the skid, and the port opens again once the skid has emptied.
  logic      open_q;
  logic      skid_valid_q;
  step_ctl_t skid_ctl_q;
  weights_t  skid_w_q;
  bytes_t    skid_a_q;
  logic      in_fire;
  logic      head_valid;
  step_ctl_t head_ctl;
  weights_t  head_w;
  bytes_t    head_a;
  logic      step_fire;
  logic      stat_fire;

  assign in_fire      = step_valid_i && step_ready_o;
  assign head_valid   = skid_valid_q || in_fire;
  assign head_ctl     = skid_valid_q ? skid_ctl_q : step_ctl_i;
  assign head_w       = skid_valid_q ? skid_w_q : w_i;
  assign head_a       = skid_valid_q ? skid_a_q : a_i;
  assign step_ready_o = open_q && !skid_valid_q;
  assign stat_fire    = stat_valid_i && stat_ready_o;

  // open_q repeats the thermal gate of this cycle from its registered input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b1;
      skid_valid_q <= 1'b0;
    end else begin
      open_q       <= open_next_i;
      skid_valid_q <= head_valid && !step_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      skid_ctl_q <= step_ctl_i;
      skid_w_q   <= w_i;
      skid_a_q   <= a_i;
    end
  end

  // ==========================================================================
  // Spacing counters
  // ==========================================================================

  gap_t gap_full_q;
  gap_t gap_half_q;
  gap_t gap_swap_q;
  gap_t gap_step_q;

  function automatic gap_t gap_next(input logic restart, input gap_t gap);
    if (restart) return gap_t'(1);
    if (gap == gap_t'(PipeClear)) return gap;
    return gap + gap_t'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_full_q <= gap_t'(PipeClear);
      gap_half_q <= gap_t'(PipeClear);
      gap_swap_q <= gap_t'(PipeClear);
      gap_step_q <= gap_t'(PipeClear);
    end else begin
      gap_full_q <= gap_next(step_fire && head_ctl.shape == ShapeFull, gap_full_q);
      gap_half_q <= gap_next(step_fire && head_ctl.shape == ShapeHalf, gap_half_q);
      gap_swap_q <= gap_next(step_fire && head_ctl.is_mode && head_ctl.first, gap_swap_q);
      gap_step_q <= gap_next(step_fire, gap_step_q);
    end
  end

  // ==========================================================================
  // Step admission
  // ==========================================================================

  typedef enum logic [1:0] {
    CapEmpty,
    CapWait,
    CapFull
  } cap_state_e;

  typedef enum logic [1:0] {
    DrainIdle,
    DrainLoad,
    DrainShift
  } drain_state_e;

  cap_state_e   cap_state_q;
  drain_state_e drain_state_q;
  logic         load_next;
  logic         shrink_ok;
  logic         capture_ok;
  logic         swap_ok;
  logic         swap_held;

  // A shorter group enters at an inner row that a taller wavefront may not
  // have reached yet. Hold the step until that wavefront has gone past.
  always_comb begin
    shrink_ok = 1'b1;
    if (head_ctl.shape == ShapeHalf) shrink_ok = gap_full_q > gap_t'(Half);
    if (head_ctl.shape == ShapeQuarter)
      shrink_ok = gap_full_q > gap_t'(3 * Quarter) && gap_half_q > gap_t'(Quarter);
  end

  // A capture fills the capture registers from row 0 two cycles after accept,
  // so it may start in the cycle that chooses their move into the drain
  // registers.
  assign capture_ok = head_ctl.is_mode || !head_ctl.last || cap_state_q == CapEmpty || load_next;

  // A load accepted with a swap goes first, because its shift lands a cycle
  // later and the swap reads the shadow registers from the next cycle.
  assign swap_ok = !(head_ctl.is_mode && head_ctl.first) || !stat_fire;
  assign step_fire = head_valid && shrink_ok && capture_ok && swap_ok;

  // Hold loads while a swap is waiting or reading the shadow registers.
  assign swap_held = skid_valid_q && skid_ctl_q.is_mode && skid_ctl_q.first;
  assign stat_ready_o = gap_swap_q >= gap_t'(SwapClear) && !swap_held;

  // ==========================================================================
  // Stationary rows
  // ==========================================================================

  // The shift enable is registered once per grid row with the load enables
  // below, so a load lands a cycle after accept.
  logic   [Dim-1:0] stat_shift_q;
  bytes_t           stat_row_q;

  always_ff @(posedge clk_i) begin
    if (stat_fire) stat_row_q <= stat_i;
  end

  // ==========================================================================
  // Skew, grid and combiner
  // ==========================================================================

  logic      [      LineLen-1:0]               line_valid;
  step_ctl_t [      LineLen-1:0]               line_ctl;
  logic      [MaxGroups*Dim-1:0][ByteBits-1:0] w_skew;
  logic      [          Dim-1:0][ByteBits-1:0] a_skew;
  acc_t      [          Dim-1:0]               row_acc;
  acc_t      [          Dim-1:0]               drain_row;
  acc_t      [          Dim-1:0]               is_sum;
  logic      [          Dim-1:0]               drain_shift;
  logic      [          Dim-1:0]               drain_load;

  gn_array_skew #(
      .Cfg       (Cfg),
      .step_ctl_t(step_ctl_t),
      .LineLen   (LineLen)
  ) u_skew (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_i      (step_fire),
      .step_ctl_i  (head_ctl),
      .w_i         (head_w),
      .a_i         (head_a),
      .line_valid_o(line_valid),
      .line_ctl_o  (line_ctl),
      .w_o         (w_skew),
      .a_o         (a_skew)
  );

  gn_array_grid #(
      .Cfg       (Cfg),
      .step_ctl_t(step_ctl_t),
      .LineLen   (LineLen)
  ) u_grid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .line_valid_i (line_valid),
      .line_ctl_i   (line_ctl),
      .w_i          (w_skew),
      .a_i          (a_skew),
      .stat_shift_i (stat_shift_q),
      .stat_i       (stat_row_q),
      .drain_shift_i(drain_shift),
      .drain_load_i (drain_load),
      .row_acc_o    (row_acc),
      .drain_o      (drain_row)
  );

  gn_array_combiner #(
      .Cfg       (Cfg),
      .step_ctl_t(step_ctl_t),
      .LineLen   (LineLen)
  ) u_combiner (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .line_valid_i(line_valid),
      .line_ctl_i  (line_ctl),
      .row_acc_i   (row_acc),
      .sum_o       (is_sum)
  );

  // ==========================================================================
  // OS drain
  // ==========================================================================

  gap_t                    cap_wait_q;
  gn_shape_e               cap_shape_q;
  logic      [TagBits-1:0] cap_tag_q;
  logic      [RowBits-1:0] drain_row_q;
  gn_shape_e               drain_shape_q;
  logic      [TagBits-1:0] drain_tag_q;
  logic                    beat_q;
  logic      [    Dim-1:0] row_shift_q;
  logic      [    Dim-1:0] row_load_q;
  logic                    os_capture;
  logic                    cap_ready;
  logic                    drain_free;
  logic                    is_arrive;

  assign os_capture = step_fire && !head_ctl.is_mode && head_ctl.last;
  assign is_arrive = line_valid[ResultTap] && line_ctl[ResultTap].is_mode;
  assign drain_shift = row_shift_q;
  assign drain_load = row_load_q;

  // The last PE captures Rows + Dim cycles after accept, in the cycle of the
  // earliest load. The capture registers move into the drain registers once
  // the last beat of the previous tile has left them, and the beats follow.
  assign cap_ready = cap_state_q == CapFull || (cap_state_q == CapWait && cap_wait_q <= gap_t'(2));
  assign drain_free = drain_state_q == DrainIdle ||
      (drain_state_q == DrainShift && beat_q && drain_row_q == '0);
  assign load_next = cap_ready && drain_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_state_q <= CapEmpty;
      cap_wait_q  <= '0;
      cap_shape_q <= ShapeFull;
      cap_tag_q   <= '0;
    end else begin
      if (os_capture) begin
        cap_state_q <= CapWait;
        cap_wait_q  <= gap_t'(shape_rows(Dim, head_ctl.shape) + Dim);
        cap_shape_q <= head_ctl.shape;
        cap_tag_q   <= head_ctl.tag;
      end else if (load_next) begin
        cap_state_q <= CapEmpty;
      end else if (cap_state_q == CapWait) begin
        cap_wait_q <= cap_wait_q - gap_t'(1);
        if (cap_wait_q == gap_t'(1)) cap_state_q <= CapFull;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state_q <= DrainIdle;
      drain_row_q   <= '0;
      drain_shape_q <= ShapeFull;
      drain_tag_q   <= '0;
    end else begin
      if (load_next) begin
        drain_shape_q <= cap_shape_q;
        drain_tag_q   <= cap_tag_q;
      end
      case (drain_state_q)
        DrainIdle: begin
          if (load_next) drain_state_q <= DrainLoad;
        end
        DrainLoad: begin
          drain_state_q <= DrainShift;
          drain_row_q   <= RowBits'(Dim - 1);
        end
        DrainShift: begin
          if (beat_q) begin
            drain_row_q <= drain_row_q - 1'b1;
            if (drain_row_q == '0) drain_state_q <= load_next ? DrainLoad : DrainIdle;
          end
        end
        default: drain_state_q <= DrainIdle;
      endcase
    end
  end

  // Each whole-grid enable has one registered copy per grid row. The copies
  // are kept apart in synthesis, because merged ones would drive all 1,024 PEs
  // from one flop again.
  for (genvar row = 0; row < Dim; row++) begin : gen_row_enable
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stat_shift_q[row] <= 1'b0;
        row_load_q[row]   <= 1'b0;
      end else begin
        stat_shift_q[row] <= stat_fire;
        row_load_q[row]   <= load_next;
      end
    end
  end

  // The beat and the shift enables are chosen a cycle ahead and registered,
  // with one shift enable per grid row to keep each fanout at one row. The
  // choice cannot see res_ready_i in the beat's own cycle, so the result queue
  // keeps a spare entry for a beat that lands on a stalled output.
  logic               shift_next;
  logic [RowBits-1:0] row_next;
  logic               beat_next;
  logic [        1:0] count;
  logic [        1:0] count_next;
  logic               push;
  logic               pop;
  logic               spare_valid_q;

  assign count      = 2'(res_valid_o) + 2'(spare_valid_q);
  assign push       = is_arrive || beat_q;
  assign pop        = res_valid_o && res_ready_i;
  assign count_next = count + 2'(push) - 2'(pop);

  always_comb begin
    shift_next = drain_state_q == DrainLoad ||
        (drain_state_q == DrainShift && !(beat_q && drain_row_q == '0));
    if (drain_state_q == DrainLoad) row_next = RowBits'(Dim - 1);
    else if (beat_q) row_next = drain_row_q - 1'b1;
    else row_next = drain_row_q;

    // An IS result owns its cycle and finds a free entry two cycles later.
    beat_next = shift_next && count_next != 2'd2 &&
        !(line_valid[ResultTap-1] && line_ctl[ResultTap-1].is_mode) &&
        !(line_valid[ResultTap-2] && line_ctl[ResultTap-2].is_mode && count_next != '0);
  end

  // Beat k sends row k of the bottom edge. Row r then only moves the values
  // of rows above it, so it shifts while k >= Dim - r and row 0 never does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= 1'b0;
      row_shift_q <= '0;
    end else begin
      beat_q <= beat_next;
      for (int unsigned row = 0; row < Dim; row++) begin
        row_shift_q[row] <= beat_next && 32'(row_next) + row >= Dim;
      end
    end
  end

  // physical row to logical row and column base
  logic [RowBits-1:0] beat_row;
  logic [ColBits-1:0] beat_col_base;

  always_comb begin
    beat_row      = drain_row_q;
    beat_col_base = '0;
    if (drain_shape_q == ShapeQuarter) begin
      beat_row      = drain_row_q & RowBits'(Quarter - 1);
      beat_col_base = ColBits'(32'(drain_row_q >> $clog2(Quarter)) * Dim);
    end
    if (drain_shape_q == ShapeHalf) begin
      beat_row      = drain_row_q & RowBits'(Half - 1);
      beat_col_base = ColBits'(32'(drain_row_q >> $clog2(Half)) * Dim);
    end
  end

  // ==========================================================================
  // Result queue
  // ==========================================================================

  lanes_t             res_q;
  logic     [Dim-1:0] is_mask;
  res_ctl_t           new_ctl;
  logic     [Dim-1:0] new_mask;
  lanes_t             new_lanes;
  res_ctl_t           spare_ctl_q;
  logic     [Dim-1:0] spare_mask_q;
  lanes_t             spare_q;
  logic               head_free;
  logic               head_from_spare;
  logic               head_from_new;
  logic               spare_load;

  function automatic logic [LaneBits-1:0] widen(input acc_t value);
    return {{(LaneBits - AccBits) {value[AccBits-1]}}, value};
  endfunction

  always_comb begin
    is_mask = '1;
    if (line_ctl[ResultTap].shape == ShapeQuarter) is_mask[Dim-1:Quarter] = '0;
    if (line_ctl[ResultTap].shape == ShapeHalf) is_mask[Dim-1:Half] = '0;

    new_ctl = '0;
    if (is_arrive) begin
      new_ctl.is_mode = 1'b1;
      new_ctl.tag     = line_ctl[ResultTap].tag;
      new_mask        = is_mask;
    end else begin
      new_ctl.row      = 6'(beat_row);
      new_ctl.col_base = beat_col_base;
      new_ctl.tag      = drain_tag_q;
      new_mask         = '1;
    end

    for (int unsigned lane = 0; lane < Dim; lane++) begin
      new_lanes[lane] = is_arrive ? widen(is_sum[lane]) : widen(drain_row[lane]);
    end
  end

  assign head_free       = !res_valid_o || res_ready_i;
  assign head_from_spare = head_free && spare_valid_q;
  assign head_from_new   = head_free && !spare_valid_q && push;
  assign spare_load      = push && !head_from_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o   <= 1'b0;
      res_ctl_o     <= '0;
      res_mask_o    <= '0;
      spare_valid_q <= 1'b0;
      spare_ctl_q   <= '0;
      spare_mask_q  <= '0;
    end else begin
      if (head_from_spare) begin
        res_valid_o <= 1'b1;
        res_ctl_o   <= spare_ctl_q;
        res_mask_o  <= spare_mask_q;
      end else if (head_from_new) begin
        res_valid_o <= 1'b1;
        res_ctl_o   <= new_ctl;
        res_mask_o  <= new_mask;
      end else if (res_ready_i) begin
        res_valid_o <= 1'b0;
      end

      if (spare_load) begin
        spare_valid_q <= 1'b1;
        spare_ctl_q   <= new_ctl;
        spare_mask_q  <= new_mask;
      end else if (head_from_spare) begin
        spare_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_from_spare) res_q <= spare_q;
    else if (head_from_new) res_q <= new_lanes;
    if (spare_load) spare_q <= new_lanes;
  end

  assign res_o = res_q;
  assign idle_o = gap_step_q == gap_t'(PipeClear) && !skid_valid_q && cap_state_q == CapEmpty &&
      drain_state_q == DrainIdle && !res_valid_o && !spare_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Dim >= 8 && (Dim & (Dim - 1)) == 0)
    else $fatal(1, "array_dim must be a power of two of at least 8");
  end

  // verilog_format: off
  // step handshake, which a stop may end in a cycle closed by the thermal gate
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i && !step_ready_o |=> step_valid_i || !open_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i && !step_ready_o ##1 step_valid_i |-> $stable(step_ctl_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i && !step_ready_o ##1 step_valid_i |-> $stable(w_i) && $stable(a_i));

  // stationary handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_valid_i && !stat_ready_o |=> stat_valid_i && $stable(stat_i));

  // result handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && !res_ready_i |=> res_valid_o && $stable(res_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && !res_ready_i |=> $stable(res_ctl_o) && $stable(res_mask_o));
  // verilog_format: on

  // IS results are never stalled, and the result queue never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && res_ctl_o.is_mode |-> res_ready_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count != 2'd2 || pop);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(is_arrive && beat_q));

  // drain order
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_q |-> drain_state_q == DrainShift);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      os_capture |-> cap_state_q == CapEmpty || load_next);
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_next |-> !beat_next);
`endif

endmodule
