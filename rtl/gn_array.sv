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
    input  logic                                   open_i,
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

  logic step_fire;
  logic stat_fire;

  assign step_fire = step_valid_i && step_ready_o;
  assign stat_fire = stat_valid_i && stat_ready_o;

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
      gap_full_q <= gap_next(step_fire && step_ctl_i.shape == ShapeFull, gap_full_q);
      gap_half_q <= gap_next(step_fire && step_ctl_i.shape == ShapeHalf, gap_half_q);
      gap_swap_q <= gap_next(step_fire && step_ctl_i.is_mode && step_ctl_i.first, gap_swap_q);
      gap_step_q <= gap_next(step_fire, gap_step_q);
    end
  end

  // ==========================================================================
  // Step admission
  // ==========================================================================

  typedef enum logic [1:0] {
    DrainIdle,
    DrainWait,
    DrainShift
  } drain_state_e;

  drain_state_e drain_state_q;
  logic shrink_ok;
  logic capture_ok;

  // A shorter group enters at an inner row that a taller wavefront may not
  // have reached yet. Hold the step until that wavefront has gone past.
  always_comb begin
    shrink_ok = 1'b1;
    if (step_ctl_i.shape == ShapeHalf) shrink_ok = gap_full_q > gap_t'(Half);
    if (step_ctl_i.shape == ShapeQuarter)
      shrink_ok = gap_full_q > gap_t'(3 * Quarter) && gap_half_q > gap_t'(Quarter);
  end

  // The PEs hold one drain, so a capture waits until the last one has left.
  assign capture_ok = step_ctl_i.is_mode || !step_ctl_i.last || drain_state_q == DrainIdle;
  // closed cycles of the thermal gate take no step
  assign step_ready_o = shrink_ok && capture_ok && open_i;

  // Hold loads while a swap is reading the shadow registers.
  assign stat_ready_o = gap_swap_q >= gap_t'(SwapClear) &&
      !(step_valid_i && step_ctl_i.is_mode && step_ctl_i.first);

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

  gn_array_skew #(
      .Cfg       (Cfg),
      .step_ctl_t(step_ctl_t),
      .LineLen   (LineLen)
  ) u_skew (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_i      (step_fire),
      .step_ctl_i  (step_ctl_i),
      .w_i         (w_i),
      .a_i         (a_i),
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
      .stat_shift_i (stat_fire),
      .stat_i       (stat_i),
      .drain_shift_i(drain_shift),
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

  gap_t                    drain_wait_q;
  logic      [RowBits-1:0] drain_row_q;
  gn_shape_e               drain_shape_q;
  logic      [TagBits-1:0] drain_tag_q;
  logic                    beat_q;
  logic      [    Dim-1:0] row_shift_q;
  logic                    os_capture;
  logic                    is_arrive;

  assign os_capture  = step_fire && !step_ctl_i.is_mode && step_ctl_i.last;
  assign is_arrive   = line_valid[ResultTap] && line_ctl[ResultTap].is_mode;
  assign drain_shift = row_shift_q;

  // The last PE captures Rows + Dim cycles after accept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state_q <= DrainIdle;
      drain_wait_q  <= '0;
      drain_row_q   <= '0;
      drain_shape_q <= ShapeFull;
      drain_tag_q   <= '0;
    end else begin
      case (drain_state_q)
        DrainIdle: begin
          if (os_capture) begin
            drain_state_q <= DrainWait;
            drain_wait_q  <= gap_t'(shape_rows(Dim, step_ctl_i.shape) + Dim);
            drain_shape_q <= step_ctl_i.shape;
            drain_tag_q   <= step_ctl_i.tag;
          end
        end
        DrainWait: begin
          drain_wait_q <= drain_wait_q - gap_t'(1);
          if (drain_wait_q == gap_t'(1)) begin
            drain_state_q <= DrainShift;
            drain_row_q   <= RowBits'(Dim - 1);
          end
        end
        DrainShift: begin
          if (beat_q) begin
            drain_row_q <= drain_row_q - 1'b1;
            if (drain_row_q == '0) drain_state_q <= DrainIdle;
          end
        end
        default: drain_state_q <= DrainIdle;
      endcase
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
    shift_next = (drain_state_q == DrainWait && drain_wait_q == gap_t'(1)) ||
        (drain_state_q == DrainShift && !(beat_q && drain_row_q == '0));
    if (drain_state_q == DrainWait) row_next = RowBits'(Dim - 1);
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
  assign idle_o = gap_step_q == gap_t'(PipeClear) && drain_state_q == DrainIdle &&
      !res_valid_o && !spare_valid_q;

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
      step_valid_i && !step_ready_o |=> step_valid_i || !$past(open_i));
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
      os_capture |-> drain_state_q == DrainIdle);
`endif

endmodule
