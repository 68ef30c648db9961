// ============================================================================
// gn_array_grid.sv : PE grid with row group injection
// ============================================================================

module gn_array_grid
  import gn_pkg::*;
#(
    parameter  gn_pkg::gn_cfg_t Cfg        = gn_pkg::GnCfgFull,
    parameter  type             step_ctl_t = gn_pkg::gn_step_ctl_t,
    parameter  int unsigned     LineLen    = 2 * Cfg.array_dim + 3,
    localparam int unsigned     MaxGroups  = 4,
    localparam int unsigned     ByteBits   = 8
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // skewed edge operands
    input  logic        [                LineLen-1:0]               line_valid_i,
    input  step_ctl_t   [                LineLen-1:0]               line_ctl_i,
    input  logic        [MaxGroups*Cfg.array_dim-1:0][ByteBits-1:0] w_i,
    input  logic        [          Cfg.array_dim-1:0][ByteBits-1:0] a_i,
    // stationary load
    input  logic        [          Cfg.array_dim-1:0]               stat_shift_i,
    input  logic        [          Cfg.array_dim-1:0][ByteBits-1:0] stat_i,
    // edges
    input  logic        [          Cfg.array_dim-1:0]               drain_shift_i,
    input  logic        [          Cfg.array_dim-1:0]               drain_load_i,
    output logic signed [          Cfg.array_dim-1:0][ AccBits-1:0] row_acc_o,
    output logic signed [          Cfg.array_dim-1:0][ AccBits-1:0] drain_o
);

  localparam int unsigned Dim = Cfg.array_dim;
  localparam int unsigned Quarter = Dim / 4;
  localparam int unsigned Half = Dim / 2;

  typedef logic [Dim-1:0][Dim-1:0] flag_grid_t;
  typedef logic [Dim-1:0][Dim-1:0][ByteBits-1:0] byte_grid_t;
  typedef logic signed [Dim-1:0][Dim-1:0][AccBits-1:0] acc_grid_t;

  // PE outputs
  flag_grid_t valid_out;
  flag_grid_t is_mode_out;
  flag_grid_t fp8_out;
  flag_grid_t first_out;
  flag_grid_t last_out;
  gn_shape_e [Dim-1:0][Dim-1:0] shape_out;
  byte_grid_t weight_out;
  byte_grid_t act_out;
  byte_grid_t stat_out;
  acc_grid_t acc_out;
  acc_grid_t drain_out;

  // Row r starts a group of the given shape.
  function automatic logic group_top(input int unsigned row, input gn_shape_e shape);
    if (row == 0) return 1'b1;
    if (row == Half) return shape != ShapeFull;
    if (row == Quarter || row == 3 * Quarter) return shape == ShapeQuarter;
    return 1'b0;
  endfunction

  // weight lane group injected at row r for the given shape
  function automatic int unsigned group_index(input int unsigned row, input gn_shape_e shape);
    if (row == Quarter) return 1;
    if (row == Half) return (shape == ShapeHalf) ? 1 : 2;
    if (row == 3 * Quarter) return 3;
    return 0;
  endfunction

  for (genvar row = 0; row < Dim; row++) begin : gen_row
    for (genvar col = 0; col < Dim; col++) begin : gen_col
      logic                       wave_valid;
      logic                       wave_is_mode;
      logic                       wave_fp8;
      logic                       wave_first;
      logic                       wave_last;
      gn_shape_e                  wave_shape;
      logic        [ByteBits-1:0] weight;
      logic        [ByteBits-1:0] act;
      logic signed [ AccBits-1:0] psum;
      logic        [ByteBits-1:0] stat;
      logic signed [ AccBits-1:0] drain;

      // ----------------------------------------------------------------------
      // Weight and control from the group top or from above
      // ----------------------------------------------------------------------

      if (row == 0) begin : gen_top
        assign wave_valid   = line_valid_i[col];
        assign wave_is_mode = line_ctl_i[col].is_mode;
        assign wave_fp8     = line_ctl_i[col].fp8;
        assign wave_first   = line_ctl_i[col].first;
        assign wave_last    = line_ctl_i[col].last;
        assign wave_shape   = line_ctl_i[col].shape;
        assign weight       = w_i[col];
      end else if (row == Quarter || row == Half || row == 3 * Quarter) begin : gen_boundary
        logic inject;
        logic pass;
        assign inject = line_valid_i[col] && group_top(row, line_ctl_i[col].shape);
        assign pass   = valid_out[row-1][col] && !group_top(row, shape_out[row-1][col]);
        always_comb begin
          if (inject) begin
            wave_valid   = 1'b1;
            wave_is_mode = line_ctl_i[col].is_mode;
            wave_fp8     = line_ctl_i[col].fp8;
            wave_first   = line_ctl_i[col].first;
            wave_last    = line_ctl_i[col].last;
            wave_shape   = line_ctl_i[col].shape;
            weight       = w_i[group_index(row, line_ctl_i[col].shape)*Dim+col];
          end else begin
            wave_valid   = pass;
            wave_is_mode = is_mode_out[row-1][col];
            wave_fp8     = fp8_out[row-1][col];
            wave_first   = first_out[row-1][col];
            wave_last    = last_out[row-1][col];
            wave_shape   = shape_out[row-1][col];
            weight       = weight_out[row-1][col];
          end
        end
      end else begin : gen_inner
        assign wave_valid   = valid_out[row-1][col];
        assign wave_is_mode = is_mode_out[row-1][col];
        assign wave_fp8     = fp8_out[row-1][col];
        assign wave_first   = first_out[row-1][col];
        assign wave_last    = last_out[row-1][col];
        assign wave_shape   = shape_out[row-1][col];
        assign weight       = weight_out[row-1][col];
      end

      // ----------------------------------------------------------------------
      // Activation, partial sum and stationary from the left
      // ----------------------------------------------------------------------

      if (col == 0) begin : gen_left
        localparam int unsigned QuarterLane = row % Quarter;
        localparam int unsigned HalfLane = row % Half;
        always_comb begin
          if (line_valid_i[QuarterLane] && line_ctl_i[QuarterLane].shape == ShapeQuarter)
            act = a_i[QuarterLane];
          else if (line_valid_i[HalfLane] && line_ctl_i[HalfLane].shape == ShapeHalf)
            act = a_i[HalfLane];
          else act = a_i[row];
        end
        assign psum = '0;
        assign stat = stat_i[row];
      end else begin : gen_inside
        assign act  = act_out[row][col-1];
        assign psum = acc_out[row][col-1];
        assign stat = stat_out[row][col-1];
      end

      if (row == 0) begin : gen_drain_top
        assign drain = '0;
      end else begin : gen_drain_inner
        assign drain = drain_out[row-1][col];
      end

      gn_pe u_pe (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .wave_valid_i  (wave_valid),
          .wave_is_mode_i(wave_is_mode),
          .wave_fp8_i    (wave_fp8),
          .wave_first_i  (wave_first),
          .wave_last_i   (wave_last),
          .wave_shape_i  (wave_shape),
          .weight_i      (weight),
          .wave_valid_o  (valid_out[row][col]),
          .wave_is_mode_o(is_mode_out[row][col]),
          .wave_fp8_o    (fp8_out[row][col]),
          .wave_first_o  (first_out[row][col]),
          .wave_last_o   (last_out[row][col]),
          .wave_shape_o  (shape_out[row][col]),
          .weight_o      (weight_out[row][col]),
          .act_i         (act),
          .act_o         (act_out[row][col]),
          .psum_i        (psum),
          .acc_o         (acc_out[row][col]),
          .stat_shift_i  (stat_shift_i[row]),
          .stat_i        (stat),
          .stat_o        (stat_out[row][col]),
          .drain_shift_i (drain_shift_i[row]),
          .drain_load_i  (drain_load_i[row]),
          .drain_i       (drain),
          .drain_o       (drain_out[row][col])
      );
    end

    assign row_acc_o[row] = acc_out[row][Dim-1];
    assign drain_o[row]   = drain_out[Dim-1][row];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // a new group never lands on a row that still carries a taller wavefront
  for (genvar col = 0; col < Dim; col++) begin : gen_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(gen_row[Quarter].gen_col[col].gen_boundary.inject &&
          gen_row[Quarter].gen_col[col].gen_boundary.pass));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(gen_row[Half].gen_col[col].gen_boundary.inject &&
          gen_row[Half].gen_col[col].gen_boundary.pass));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(gen_row[3*Quarter].gen_col[col].gen_boundary.inject &&
          gen_row[3*Quarter].gen_col[col].gen_boundary.pass));
  end
`endif

endmodule
