// ============================================================================
// gn_pu_vec.sv : VECTOR work items of one PU
// ============================================================================

module gn_pu_vec
  import gn_pkg::*;
  import gn_seq_pkg::*;
  import gn_pu_vec_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Lanes = Cfg.vec_lanes
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             work_valid_i,
    output logic                                             work_ready_o,
    input  gn_work_t                                         work_i,
    input  logic                                             work_cancelled_i,
    input  logic                                             cancel_i,
    input  logic        [                31:0]               cancel_seq_i,
    output logic                                             evt_valid_o,
    output gn_pu_evt_t                                       evt_o,
    output logic                                             busy_o,
    input  logic                                             thermal_i,
    // stream DMA
    output logic                                             desc_valid_o,
    input  logic                                             desc_ready_i,
    output gn_rd_desc_t                                      desc_o,
    input  logic                                             res_done_i,
    input  logic                                             wr_done_i,
    input  logic                                             err_valid_i,
    input  gn_err_e                                          err_code_i,
    input  gn_laddr_t                                        err_addr_i,
    output logic                                             abort_o,
    input  logic                                             drained_i,
    output logic                                             dma_clear_o,
    output logic                                             wr_valid_o,
    input  logic                                             wr_ready_i,
    output gn_wr_piece_t                                     wr_piece_o,
    // buffers
    output logic                                             abuf_req_valid_o,
    input  logic                                             abuf_req_ready_i,
    output logic        [      BufRowBits-1:0]               abuf_req_row_o,
    output logic        [        BufBanks-1:0]               abuf_req_banks_o,
    input  logic                                             abuf_rsp_valid_i,
    input  logic        [  BufRowDataBits-1:0]               abuf_rsp_rdata_i,
    input  logic                                             abuf_rsp_double_i,
    output logic        [                 1:0]               acc_req_valid_o,
    input  logic        [                 1:0]               acc_req_ready_i,
    output logic        [                 1:0][BufRowBits-1:0] acc_req_row_o,
    output logic        [                 1:0][  BufBanks-1:0] acc_req_banks_o,
    input  logic        [                 1:0]               acc_rsp_valid_i,
    input  logic        [                 1:0][BufRowDataBits-1:0] acc_rsp_rdata_i,
    input  logic        [                 1:0]               acc_rsp_double_i,
    // lanes
    output logic                                             vec_valid_o,
    input  logic                                             vec_ready_i,
    output logic        [           Lanes-1:0][LaneBits-1:0] vec_acc_o,
    output logic        [           Lanes-1:0]               vec_mask_o,
    output logic        [           Lanes-1:0][        31:0] vec_wscale_o,
    output logic        [           Lanes-1:0][        31:0] vec_resid_o,
    output logic        [                63:0]               vec_tag_o,
    output gn_ofmt_e                                         vec_ofmt_o,
    output logic                                             vec_residual_o,
    output logic        [                31:0]               vec_xscale_o,
    output logic        [                31:0]               vec_oscale_o,
    output gn_vec_pkg::gn_vec_dexp_t [Lanes-1:0]             vec_dexp_o,
    output gn_vec_pkg::gn_vec_side_t [Lanes-1:0]             vec_side_o,
    output logic                                             vec_wide_o,
    input  logic                                             vec_out_valid_i,
    output logic                                             vec_out_ready_o,
    input  logic        [     HbmDataBits-1:0]               vec_out_bytes_i,
    input  logic        [                63:0]               vec_out_tag_i
);

  localparam int unsigned DrainWait = 4;
  localparam int unsigned UnitLog2 = 11;
  localparam int unsigned CountBits = 22;
  localparam logic [BufAddrBits-1:0] SlotBytes = BufAddrBits'(32768);
  localparam logic [BufAddrBits-1:0] X2Base = BufAddrBits'(16384 + 128);
  localparam logic [18:0] PreloadLimit = 19'(Cfg.abuf_bytes);

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StRun,
    StWrite,
    StStop,
    StDrain,
    StClear,
    StEvent
  } state_e;

  typedef enum logic [3:0] {
    LdParams,
    LdLengths,
    LdX,
    LdX2,
    LdDone,
    LdPosition,
    LdPositionWait,
    LdProduct,
    LdBase,
    LdTable
  } load_e;

  // Rotary units, floor(2048 / HEAD_DIM) whole heads for each half head
  localparam logic [BufAddrBits-1:0] TableBase = BufAddrBits'(16384);

  function automatic logic [256:0][11:0] rotary_units();
    logic [256:0][11:0] elements;
    elements[0] = '0;
    for (int half = 1; half <= 256; half++) begin
      elements[half] = 12'((1024 / half) * 2 * half);
    end
    return elements;
  endfunction

  localparam logic [256:0][11:0] RotaryUnit = rotary_units();

  // ==========================================================================
  // Item register and settings
  // ==========================================================================

  state_e          state_q;
  gn_work_t        work_q;
  gn_vec_t         vec;
  logic            cancelled_q;
  logic            unsupported_q;
  logic            failed_q;
  gn_err_e         err_code_q;
  gn_laddr_t       err_addr_q;
  logic            wr_done_q;
  logic [     2:0] drain_wait_q;
  logic            taken_cancel;
  logic            cancel_hit;

  assign vec          = work_q.vec;
  assign taken_cancel = cancel_i && seq_at_or_after(work_i.seq, cancel_seq_i);
  assign cancel_hit   = cancel_i && seq_at_or_after(work_q.seq, cancel_seq_i);

  logic [ 1:0] x_log2;
  logic [ 1:0] x2_log2;
  logic [ 1:0] y_log2;
  logic        x2_en;
  logic        rotary;
  logic [11:0] unit_elements;
  logic [18:0] param_bytes;
  logic [18:0] length_bytes;
  logic [ 1:0] descs_per_unit;
  logic [ 1:0] preload_descs;
  logic        runnable;
  logic        row_op;
  logic        rmsnorm;
  logic        softmax;
  logic [18:0] row_bytes;
  logic [ 2:0] unit_rows_log2;
  logic [15:0] load_rows;
  logic [15:0] pass_rows;
  logic [15:0] load_rows_left;
  logic [15:0] pass_rows_left;

  assign x_log2         = size_log2(vec.in_fmt);
  assign x2_log2        = size_log2(vec.in2_fmt);
  assign y_log2         = size_log2(vec.out_fmt);
  assign x2_en          = vec.op inside {VopAdd, VopMul};
  assign rotary         = vec.op == VopRotary;
  assign unit_elements  = rotary ? RotaryUnit[vec.head_dim[9:1]] : 12'(1 << UnitLog2);
  assign param_bytes    = ((vec.op inside {VopDequant, VopRequant} && vec.chan_en) || rmsnorm)
                          ? ((19'(vec.cols) << 2) + 19'd63) & ~19'd63 : '0;
  assign length_bytes   = (vec.len_en || rotary) ? ((19'(vec.rows) << 2) + 19'd63) & ~19'd63 : '0;
  assign descs_per_unit = (x2_en || rotary) ? 2'd2 : 2'd1;
  assign preload_descs  = 2'(param_bytes != '0) + 2'(length_bytes != '0);

  // The element-wise operators, ROTARY, RMSNORM and SOFTMAX have engines, the
  // others complete UNSUPPORTED.
  assign runnable = (vec.op inside {VopDequant, VopAdd, VopMul, VopSilu, VopGelu, VopRotary}
                     || (vec.op == VopRequant && vec.out_fmt inside {VfmtFp8, VfmtInt8})
                     || (row_op && row_bytes <= 19'(SlotBytes)))
                    && vec.rows != '0 && vec.cols != '0
                    && param_bytes + length_bytes <= PreloadLimit;

  // ==========================================================================
  // Row units
  // ==========================================================================

  // A row operator unit is R whole rows, the largest of 16, 8, 4, 2 and 1
  // rows of 64-byte multiples that fits one slot.
  assign rmsnorm        = vec.op == VopRmsnorm;
  assign softmax        = vec.op == VopSoftmax;
  assign row_op         = rmsnorm || softmax;
  assign row_bytes      = ((19'(vec.cols) << x_log2) + 19'd63) & ~19'd63;
  assign unit_rows_log2 = (row_bytes <= 19'd2048) ? 3'd4 : (row_bytes <= 19'd4096) ? 3'd3
                          : (row_bytes <= 19'd8192) ? 3'd2 : (row_bytes <= 19'd16384) ? 3'd1 : 3'd0;

  // ==========================================================================
  // Control
  // ==========================================================================

  logic pass_busy;
  logic pass_ecc_error;

  // rotary table rows
  logic [BufAddrBits-1:0] position_addr;
  logic                   position_fire;
  logic [           31:0] position_q;
  logic [           31:0] product_low_q;
  logic [           15:0] product_high_q;
  gn_laddr_t              table_addr_q;
  logic [           15:0] table_bytes;
  logic [1:0][       3:0] table_offset_q;
  logic                   pass_abuf_valid;
  logic [ BufRowBits-1:0] pass_abuf_row;
  logic [   BufBanks-1:0] pass_abuf_banks;
  logic                   position_request;
  logic                   position_held_q;
  logic                   position_busy;
  logic [CountBits+1:0]   needed_preload;
  logic position_ecc_error;
  logic pass_stop;
  logic stop_request;
  logic thermal_fail;
  logic units_issued;

  assign thermal_fail = thermal_i && !cancel_hit && state_q == StRun;
  assign stop_request = err_valid_i || pass_ecc_error || position_ecc_error || cancel_hit
                        || thermal_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      work_q        <= '0;
      cancelled_q   <= 1'b0;
      unsupported_q <= 1'b0;
      failed_q      <= 1'b0;
      err_code_q    <= ErrNone;
      err_addr_q    <= '0;
      wr_done_q     <= 1'b0;
      drain_wait_q  <= '0;
    end else if (clear_i) begin
      state_q   <= StIdle;
      wr_done_q <= 1'b0;
    end else begin
      if (wr_done_i) begin
        wr_done_q <= 1'b1;
      end
      if (state_q inside {StRun, StWrite} && stop_request) begin
        failed_q    <= err_valid_i || pass_ecc_error || position_ecc_error || thermal_fail;
        cancelled_q <= !(err_valid_i || pass_ecc_error || position_ecc_error || thermal_fail);
        err_code_q  <= err_valid_i ? err_code_i : ((pass_ecc_error || position_ecc_error)
                       ? ErrEccUncorr : (thermal_fail ? ErrThermalCrit : ErrNone));
        err_addr_q  <= err_valid_i ? err_addr_i : '0;
        state_q     <= StStop;
      end else begin
        case (state_q)
          StIdle: begin
            if (work_valid_i) begin
              work_q        <= work_i;
              cancelled_q   <= work_cancelled_i || taken_cancel;
              unsupported_q <= 1'b0;
              failed_q      <= 1'b0;
              err_code_q    <= ErrNone;
              err_addr_q    <= '0;
              wr_done_q     <= 1'b0;
              state_q       <= (work_cancelled_i || taken_cancel) ? StEvent : StCheck;
            end
          end
          StCheck: begin
            if (!runnable) begin
              unsupported_q <= 1'b1;
              state_q       <= StEvent;
            end else if (cancel_hit) begin
              cancelled_q <= 1'b1;
              state_q     <= StEvent;
            end else begin
              state_q <= StRun;
            end
          end
          StRun: begin
            if (units_issued && !pass_busy) begin
              state_q <= StWrite;
            end
          end
          StWrite: begin
            if (wr_done_q || wr_done_i) begin
              state_q <= StEvent;
            end
          end
          StStop: begin
            drain_wait_q <= '0;
            state_q      <= StDrain;
          end
          StDrain: begin
            if (drain_wait_q != 3'(DrainWait)) begin
              drain_wait_q <= drain_wait_q + 1'b1;
            end else if (drained_i && !pass_busy && !position_busy) begin
              state_q <= StClear;
            end
          end
          StClear: begin
            state_q <= StEvent;
          end
          StEvent: begin
            state_q <= StIdle;
          end
          default: begin
            state_q <= StIdle;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Source loads
  // ==========================================================================

  // Unit u lands in slot u mod 2, and it loads once unit u - 2 has left that
  // slot. P and LEN land in the activation buffer ahead of the first unit.
  load_e                        load_q;
  logic       [CountBits-1:0]   loaded_q;
  logic       [CountBits-1:0]   read_done_q;
  logic       [         15:0]   load_row_q;
  logic       [         15:0]   load_first_q;
  logic       [         16:0]   load_left;
  logic                         load_row_end;
  gn_laddr_t                    load_x_row_q;
  gn_laddr_t                    load_x2_row_q;
  logic       [         11:0]   load_count;
  logic       [          5:0]   load_skew;
  logic       [         13:0]   load_x_bytes;
  logic       [         13:0]   load_x2_bytes;
  logic                         load_last_unit;
  logic                         slot_free;
  logic                         desc_fire;
  logic                         desc_ready;
  logic                         desc_valid_q;
  gn_rd_desc_t                  desc_next;
  gn_rd_desc_t                  desc_q;
  logic                         unit_loaded;
  logic                         pass_read_done;

  assign load_left      = 17'(vec.cols) - 17'(load_first_q);
  assign load_row_end   = load_left <= 17'(unit_elements);
  assign load_count     = load_row_end ? 12'(load_left) : unit_elements;
  assign load_skew      = 6'(load_first_q << x_log2);
  assign load_x_bytes   = ((14'(load_skew) + (14'(load_count) << x_log2)) + 14'd63) & ~14'd63;
  assign load_x2_bytes  = ((14'(load_count) << x2_log2) + 14'd63) & ~14'd63;
  assign load_last_unit = row_op ? load_rows == load_rows_left
                          : load_row_q == vec.rows - 1'b1 && load_row_end;
  assign slot_free      = (loaded_q - read_done_q) < CountBits'(2);
  assign desc_fire      = desc_valid_o && desc_ready_i;
  assign unit_loaded    = desc_fire && (load_q inside {LdX2, LdTable} || (load_q == LdX && !x2_en
                                                                             && !rotary));

  always_comb begin
    desc_next       = '0;
    desc_next.count = {16'd1, 16'd1, 16'd1, 16'd1};
    desc_next.cls   = RdClassReserved;
    case (load_q)
      LdParams: begin
        desc_next.base           = vec.p_addr;
        desc_next.count[0]       = param_bytes[16] ? 16'd32768 : 16'(param_bytes);
        desc_next.count[1]       = param_bytes[16] ? 16'd2 : 16'd1;
        desc_next.stride[1]      = 32'd32768;
        desc_next.dest           = LandAbuf;
        desc_next.land_stride[1] = SlotBytes;
      end
      LdLengths: begin
        desc_next.base           = rotary ? vec.aux_addr : vec.len_addr;
        desc_next.count[0]       = length_bytes[16] ? 16'd32768 : 16'(length_bytes);
        desc_next.count[1]       = length_bytes[16] ? 16'd2 : 16'd1;
        desc_next.stride[1]      = 32'd32768;
        desc_next.dest           = LandAbuf;
        desc_next.land_base      = BufAddrBits'(param_bytes);
        desc_next.land_stride[1] = SlotBytes;
      end
      LdTable: begin
        desc_next.base      = {table_addr_q[31:6], 6'd0};
        desc_next.count[0]  = table_bytes;
        desc_next.dest      = LandAccbuf;
        desc_next.land_base = (loaded_q[0] ? SlotBytes : '0) + TableBase;
        desc_next.last      = load_last_unit;
      end
      LdX2: begin
        desc_next.base      = load_x2_row_q + (gn_laddr_t'(load_first_q) << x2_log2);
        desc_next.count[0]  = 16'(load_x2_bytes);
        desc_next.dest      = LandAccbuf;
        desc_next.land_base = (loaded_q[0] ? SlotBytes : '0) + X2Base;
        desc_next.last      = load_last_unit;
      end
      default: begin
        desc_next.base      = load_x_row_q + ((gn_laddr_t'(load_first_q) << x_log2) & ~gn_laddr_t'(63));
        desc_next.count[0]  = 16'(load_x_bytes);
        desc_next.dest      = LandAccbuf;
        desc_next.land_base = loaded_q[0] ? SlotBytes : '0;
        desc_next.last      = load_last_unit && !x2_en && !rotary;
      end
    endcase

    // whole rows of a row operator unit, packed at their rounded size
    if (row_op && load_q == LdX) begin
      desc_next.base           = load_x_row_q;
      desc_next.count[0]       = 16'(row_bytes);
      desc_next.count[1]       = load_rows;
      desc_next.stride[1]      = vec.x_stride;
      desc_next.land_stride[1] = BufAddrBits'(row_bytes);
    end
  end

  assign desc_ready = state_q == StRun && (load_q inside {LdParams, LdLengths, LdX2, LdTable}
                                           || (load_q == LdX && slot_free));

  // The descriptor leaves from a register, so that its fields meet the port
  // budget. It is formed from the load state of the cycle before, so none is
  // offered in the cycle after one is taken, in which that state moves on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= desc_ready && !desc_fire && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    desc_q <= desc_next;
  end

  assign desc_valid_o = desc_valid_q && state_q == StRun;
  assign desc_o       = desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q        <= LdDone;
      loaded_q      <= '0;
      read_done_q   <= '0;
      load_row_q    <= '0;
      load_first_q  <= '0;
      load_x_row_q  <= '0;
      load_x2_row_q <= '0;
    end else if (state_q == StCheck) begin
      load_q        <= (param_bytes != '0) ? LdParams : ((length_bytes != '0) ? LdLengths : LdX);
      loaded_q      <= '0;
      read_done_q   <= '0;
      load_row_q    <= '0;
      load_first_q  <= '0;
      load_x_row_q  <= vec.x_addr;
      load_x2_row_q <= vec.x2_addr;
    end else begin
      if (pass_read_done) begin
        read_done_q <= read_done_q + 1'b1;
      end
      if (desc_fire) begin
        case (load_q)
          LdParams:  load_q <= (length_bytes != '0) ? LdLengths : LdX;
          LdLengths: load_q <= LdX;
          LdX: begin
            if (rotary) load_q <= (load_first_q == '0) ? LdPosition : LdTable;
            else load_q <= x2_en ? LdX2 : (load_last_unit ? LdDone : LdX);
          end
          LdX2, LdTable: load_q <= load_last_unit ? LdDone : LdX;
          default: load_q <= LdDone;
        endcase
      end
      case (load_q)
        LdPosition:     if (position_fire) load_q <= LdPositionWait;
        LdPositionWait: if (abuf_rsp_valid_i) load_q <= LdProduct;
        LdProduct:      load_q <= LdBase;
        LdBase:         load_q <= LdTable;
        default:        ;
      endcase
      if (unit_loaded && row_op) begin
        loaded_q     <= loaded_q + 1'b1;
        load_row_q   <= load_row_q + load_rows;
        load_x_row_q <= load_x_row_q + (vec.x_stride << unit_rows_log2);
      end else if (unit_loaded) begin
        loaded_q <= loaded_q + 1'b1;
        if (load_row_end) begin
          load_first_q  <= '0;
          load_row_q    <= load_row_q + 1'b1;
          load_x_row_q  <= load_x_row_q + vec.x_stride;
          load_x2_row_q <= load_x2_row_q + vec.x2_stride;
        end else begin
          load_first_q <= load_first_q + 16'(unit_elements);
        end
      end
    end
  end

  // ==========================================================================
  // Units to the pass engine
  // ==========================================================================

  logic [CountBits+1:0] landed_q;
  logic [CountBits+1:0] needed_q;
  logic [CountBits-1:0] passed_q;
  logic [         15:0] pass_row_q;
  logic [         15:0] pass_first_q;
  logic [         16:0] pass_left;
  logic                 pass_row_end;
  gn_laddr_t            pass_y_row_q;
  logic                 unit_valid;
  logic                 unit_ready;
  logic [         11:0] pass_count;

  assign pass_left    = 17'(vec.cols) - 17'(pass_first_q);
  assign pass_row_end = pass_left <= 17'(unit_elements);
  assign pass_count   = pass_row_end ? 12'(pass_left) : unit_elements;
  assign unit_valid   = state_q == StRun && !units_issued && landed_q >= needed_q;
  assign units_issued = pass_row_q == vec.rows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q     <= '0;
      needed_q     <= '0;
      passed_q     <= '0;
      pass_row_q   <= '0;
      pass_first_q <= '0;
      pass_y_row_q <= '0;
    end else if (state_q == StCheck) begin
      landed_q     <= '0;
      needed_q     <= (CountBits + 2)'(preload_descs) + (CountBits + 2)'(descs_per_unit);
      passed_q     <= '0;
      pass_row_q   <= '0;
      pass_first_q <= '0;
      pass_y_row_q <= vec.y_addr;
    end else begin
      if (res_done_i) begin
        landed_q <= landed_q + 1'b1;
      end
      if (unit_valid && unit_ready && row_op) begin
        passed_q     <= passed_q + 1'b1;
        needed_q     <= needed_q + (CountBits + 2)'(descs_per_unit);
        pass_row_q   <= pass_row_q + pass_rows;
        pass_y_row_q <= pass_y_row_q + (vec.y_stride << unit_rows_log2);
      end else if (unit_valid && unit_ready) begin
        passed_q <= passed_q + 1'b1;
        needed_q <= needed_q + (CountBits + 2)'(descs_per_unit);
        if (pass_row_end) begin
          pass_first_q <= '0;
          pass_row_q   <= pass_row_q + 1'b1;
          pass_y_row_q <= pass_y_row_q + vec.y_stride;
        end else begin
          pass_first_q <= pass_first_q + 16'(unit_elements);
        end
      end
    end
  end

  // ==========================================================================
  // Rotary table rows
  // ==========================================================================

  // The first unit of a row reads its position from the activation buffer,
  // where the positions were preloaded, and then the table row of that
  // position. The pass engine leaves the activation buffer port to this read
  // during a ROTARY item, because ROTARY has no P or LEN.
  assign needed_preload   = (CountBits + 2)'(preload_descs);
  assign position_addr    = load_row_q << 2;
  assign position_request = position_held_q || (state_q == StRun && load_q == LdPosition
                                                && landed_q >= needed_preload);
  assign position_fire    = position_request && abuf_req_ready_i;
  assign position_busy    = position_held_q || load_q == LdPositionWait;
  assign table_bytes      = ((16'(table_addr_q[5:0]) + {vec.head_dim[13:0], 2'b00} + 16'd63) >> 6) << 6;
  assign position_ecc_error = state_q == StRun && load_q == LdPositionWait && abuf_rsp_valid_i
                              && abuf_rsp_double_i;

  assign abuf_req_valid_o = rotary ? position_request : pass_abuf_valid;
  assign abuf_req_row_o   = rotary ? position_addr[BufAddrBits-1-:BufRowBits] : pass_abuf_row;
  assign abuf_req_banks_o = rotary ? BufBanks'(1'b1) << position_addr[7:5] : pass_abuf_banks;

  // a stalled position read stays up through a stop until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_held_q <= 1'b0;
    end else if (clear_i) begin
      position_held_q <= 1'b0;
    end else begin
      position_held_q <= position_request && !abuf_req_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q     <= '0;
      product_low_q  <= '0;
      product_high_q <= '0;
      table_addr_q   <= '0;
      table_offset_q <= '0;
    end else begin
      if (load_q == LdPositionWait && abuf_rsp_valid_i) begin
        position_q <= abuf_rsp_rdata_i[{position_addr[7:2], 5'd0}+:32];
      end
      // The 32 by 16 bit product takes two 16 by 16 bit halves, which
      // LdBase adds with the table base, because one multiplier of the full
      // width does not fit one cycle.
      if (load_q == LdProduct) begin
        product_low_q  <= position_q[15:0] * {vec.head_dim[13:0], 2'b00};
        product_high_q <= position_q[31:16] * {vec.head_dim[13:0], 2'b00};
      end
      if (load_q == LdBase) begin
        table_addr_q <= vec.p_addr + product_low_q + {product_high_q, 16'd0};
      end
      if (desc_fire && load_q == LdTable) begin
        table_offset_q[loaded_q[0]] <= table_addr_q[5:2];
      end
    end
  end

  // ==========================================================================
  // Row units to the row engine
  // ==========================================================================

  assign load_rows_left = vec.rows - load_row_q;
  assign pass_rows_left = vec.rows - pass_row_q;
  assign load_rows      = (load_rows_left >> unit_rows_log2) != '0 ? 16'd1 << unit_rows_log2
                          : load_rows_left;
  assign pass_rows      = (pass_rows_left >> unit_rows_log2) != '0 ? 16'd1 << unit_rows_log2
                          : pass_rows_left;

  // ==========================================================================
  // Pass engine
  // ==========================================================================

  assign pass_stop = state_q inside {StStop, StDrain, StClear};

  logic                                   element_unit_ready;
  logic                                   element_read_done;
  logic                                   element_busy;
  logic                                   element_ecc_error;
  logic                                   element_abuf_req_valid;
  logic [      BufRowBits-1:0]            element_abuf_req_row;
  logic [        BufBanks-1:0]            element_abuf_req_banks;
  logic [                 1:0]            element_acc_req_valid;
  logic [                 1:0][BufRowBits-1:0] element_acc_req_row;
  logic [                 1:0][  BufBanks-1:0] element_acc_req_banks;
  logic                                   element_vec_valid;
  logic [           Lanes-1:0][LaneBits-1:0] element_vec_acc;
  logic [           Lanes-1:0]            element_vec_mask;
  logic [           Lanes-1:0][      31:0] element_vec_wscale;
  logic [           Lanes-1:0][      31:0] element_vec_resid;
  logic [                63:0]            element_vec_tag;
  gn_ofmt_e                               element_vec_ofmt;
  logic                                   element_vec_residual;
  logic [                31:0]            element_vec_xscale;
  logic [                31:0]            element_vec_oscale;
  gn_vec_pkg::gn_vec_dexp_t [Lanes-1:0]   element_vec_dexp;
  gn_vec_pkg::gn_vec_side_t [Lanes-1:0]   element_vec_side;
  logic                                   element_vec_out_ready;
  logic                                   element_wr_valid;
  gn_wr_piece_t                           element_wr_piece;
  logic                                   share_valid;
  gn_vec_pkg::gn_sfu_op_e                 share_op;
  logic [           Lanes-1:0][      31:0] share_a;
  logic [           Lanes-1:0][      31:0] share_b;
  logic                                   share_done;
  logic [           Lanes-1:0][      31:0] share_y;
  gn_vec_pkg::gn_wide_t [Lanes-1:0]       share_wide;

  gn_pu_vec_pass #(
      .Cfg    (Cfg),
      .piece_t(gn_wr_piece_t)
  ) u_pass (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .stop_i           (pass_stop),
      .op_i             (vec.op),
      .act_i            (vec.act),
      .in_fmt_i         (vec.in_fmt),
      .in2_fmt_i        (vec.in2_fmt),
      .out_fmt_i        (vec.out_fmt),
      .len_en_i         (vec.len_en),
      .chan_en_i        (vec.chan_en),
      .cols_i           (vec.cols),
      .scale_i          (vec.scale),
      .out_scale_i      (vec.out_scale),
      .len_base_i       (BufAddrBits'(param_bytes)),
      .y_layout_i       (vec.y_layout),
      .y_stride_i       (vec.y_stride),
      .head_dim_i       (vec.head_dim),
      .unit_valid_i     (unit_valid && !row_op),
      .unit_ready_o     (element_unit_ready),
      .unit_slot_i      (passed_q[0]),
      .unit_row_i       (pass_row_q),
      .unit_first_i     (pass_first_q),
      .unit_count_i     (pass_count),
      .unit_table_i     (table_offset_q[passed_q[0]]),
      .unit_skew_i      (6'(pass_first_q << x_log2) >> x_log2),
      .unit_row_start_i (pass_first_q == '0),
      .unit_last_i      (pass_row_q == vec.rows - 1'b1 && pass_row_end),
      .unit_y_addr_i    (pass_y_row_q + (gn_laddr_t'(pass_first_q) << y_log2)),
      .read_done_o      (element_read_done),
      .busy_o           (element_busy),
      .ecc_error_o      (element_ecc_error),
      .abuf_req_valid_o (element_abuf_req_valid),
      .abuf_req_ready_i (abuf_req_ready_i),
      .abuf_req_row_o   (element_abuf_req_row),
      .abuf_req_banks_o (element_abuf_req_banks),
      .abuf_rsp_valid_i (abuf_rsp_valid_i && !rotary && !row_op),
      .abuf_rsp_rdata_i (abuf_rsp_rdata_i),
      .abuf_rsp_double_i(abuf_rsp_double_i),
      .acc_req_valid_o  (element_acc_req_valid),
      .acc_req_ready_i  (acc_req_ready_i),
      .acc_req_row_o    (element_acc_req_row),
      .acc_req_banks_o  (element_acc_req_banks),
      .acc_rsp_valid_i  (acc_rsp_valid_i & {2{!row_op}}),
      .acc_rsp_rdata_i  (acc_rsp_rdata_i),
      .acc_rsp_double_i (acc_rsp_double_i),
      .vec_valid_o      (element_vec_valid),
      .vec_ready_i      (vec_ready_i),
      .vec_acc_o        (element_vec_acc),
      .vec_mask_o       (element_vec_mask),
      .vec_wscale_o     (element_vec_wscale),
      .vec_resid_o      (element_vec_resid),
      .vec_tag_o        (element_vec_tag),
      .vec_ofmt_o       (element_vec_ofmt),
      .vec_residual_o   (element_vec_residual),
      .vec_xscale_o     (element_vec_xscale),
      .vec_oscale_o     (element_vec_oscale),
      .vec_dexp_o       (element_vec_dexp),
      .vec_side_o       (element_vec_side),
      .vec_out_valid_i  (vec_out_valid_i && !row_op),
      .vec_out_ready_o  (element_vec_out_ready),
      .vec_out_bytes_i  (vec_out_bytes_i),
      .vec_out_tag_i    (vec_out_tag_i),
      .wr_valid_o       (element_wr_valid),
      .wr_ready_i       (wr_ready_i),
      .wr_piece_o       (element_wr_piece),
      .share_valid_i    (share_valid),
      .share_op_i       (share_op),
      .share_a_i        (share_a),
      .share_b_i        (share_b),
      .share_wide_o     (share_wide),
      .share_valid_o    (share_done),
      .share_y_o        (share_y)
  );

  // ==========================================================================
  // Row engine
  // ==========================================================================

  logic                                   row_unit_ready;
  logic                                   row_read_done;
  logic                                   row_busy;
  logic                                   row_ecc_error;
  logic                                   row_abuf_req_valid;
  logic [      BufRowBits-1:0]            row_abuf_req_row;
  logic [        BufBanks-1:0]            row_abuf_req_banks;
  logic                                   row_acc_req_valid;
  logic [      BufRowBits-1:0]            row_acc_req_row;
  logic [        BufBanks-1:0]            row_acc_req_banks;
  logic                                   row_vec_valid;
  logic [           Lanes-1:0][LaneBits-1:0] row_vec_acc;
  logic [           Lanes-1:0]            row_vec_mask;
  logic [           Lanes-1:0][      31:0] row_vec_wscale;
  logic [           Lanes-1:0][      31:0] row_vec_resid;
  logic [                63:0]            row_vec_tag;
  gn_ofmt_e                               row_vec_ofmt;
  logic                                   row_vec_residual;
  logic [                31:0]            row_vec_xscale;
  logic [                31:0]            row_vec_oscale;
  gn_vec_pkg::gn_vec_dexp_t [Lanes-1:0]   row_vec_dexp;
  logic                                   row_vec_out_ready;
  logic                                   row_share_valid;
  logic [                31:0]            row_share_a;
  logic                                   soft_share_valid;
  gn_vec_pkg::gn_sfu_op_e                 soft_share_op;
  logic [           Lanes-1:0][      31:0] soft_share_a;
  logic [           Lanes-1:0][      31:0] soft_share_b;
  logic                                   soft_vec_valid;
  logic [           Lanes-1:0][LaneBits-1:0] soft_vec_acc;
  logic [           Lanes-1:0]            soft_vec_mask;
  logic [                63:0]            soft_vec_tag;
  logic [                31:0]            soft_vec_xscale;
  gn_vec_pkg::gn_vec_dexp_t [Lanes-1:0]   soft_vec_dexp;
  logic                                   row_wr_valid;
  gn_wr_piece_t                           row_wr_piece;

  gn_pu_vec_row #(
      .Cfg    (Cfg),
      .piece_t(gn_wr_piece_t)
  ) u_row (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .stop_i           (pass_stop),
      .softmax_i        (softmax),
      .scale_i          (vec.scale),
      .in_fmt_i         (vec.in_fmt),
      .out_fmt_i        (vec.out_fmt),
      .len_en_i         (vec.len_en),
      .cols_i           (vec.cols),
      .eps_i            (vec.eps),
      .out_scale_i      (vec.out_scale),
      .len_base_i       (BufAddrBits'(param_bytes)),
      .row_bytes_i      (16'(row_bytes)),
      .y_stride_i       (vec.y_stride),
      .unit_valid_i     (unit_valid && row_op),
      .unit_ready_o     (row_unit_ready),
      .unit_slot_i      (passed_q[0]),
      .unit_row_i       (pass_row_q),
      .unit_rows_i      (5'(pass_rows)),
      .unit_last_i      (pass_rows == pass_rows_left),
      .unit_y_addr_i    (pass_y_row_q),
      .read_done_o      (row_read_done),
      .busy_o           (row_busy),
      .ecc_error_o      (row_ecc_error),
      .abuf_req_valid_o (row_abuf_req_valid),
      .abuf_req_ready_i (abuf_req_ready_i),
      .abuf_req_row_o   (row_abuf_req_row),
      .abuf_req_banks_o (row_abuf_req_banks),
      .abuf_rsp_valid_i (abuf_rsp_valid_i && row_op),
      .abuf_rsp_rdata_i (abuf_rsp_rdata_i),
      .abuf_rsp_double_i(abuf_rsp_double_i),
      .acc_req_valid_o  (row_acc_req_valid),
      .acc_req_ready_i  (acc_req_ready_i[0]),
      .acc_req_row_o    (row_acc_req_row),
      .acc_req_banks_o  (row_acc_req_banks),
      .acc_rsp_valid_i  (acc_rsp_valid_i[0] && row_op),
      .acc_rsp_rdata_i  (acc_rsp_rdata_i[0]),
      .acc_rsp_double_i (acc_rsp_double_i[0]),
      .sfu_valid_o      (row_share_valid),
      .sfu_a_o          (row_share_a),
      .sfu_valid_i      (share_done && !softmax),
      .sfu_y_i          (share_y[0]),
      .soft_sfu_valid_o (soft_share_valid),
      .soft_sfu_op_o    (soft_share_op),
      .soft_sfu_a_o     (soft_share_a),
      .soft_sfu_b_o     (soft_share_b),
      .soft_sfu_valid_i (share_done && softmax),
      .soft_sfu_y_i     (share_y),
      .soft_sfu_wide_i  (share_wide),
      .vec_valid_o      (row_vec_valid),
      .vec_ready_i      (vec_ready_i),
      .vec_acc_o        (row_vec_acc),
      .vec_mask_o       (row_vec_mask),
      .vec_wscale_o     (row_vec_wscale),
      .vec_resid_o      (row_vec_resid),
      .vec_tag_o        (row_vec_tag),
      .vec_ofmt_o       (row_vec_ofmt),
      .vec_residual_o   (row_vec_residual),
      .vec_xscale_o     (row_vec_xscale),
      .vec_oscale_o     (row_vec_oscale),
      .vec_dexp_o       (row_vec_dexp),
      .soft_vec_valid_o (soft_vec_valid),
      .soft_vec_acc_o   (soft_vec_acc),
      .soft_vec_mask_o  (soft_vec_mask),
      .soft_vec_tag_o   (soft_vec_tag),
      .soft_vec_xscale_o(soft_vec_xscale),
      .soft_vec_dexp_o  (soft_vec_dexp),
      .vec_out_valid_i  (vec_out_valid_i && row_op),
      .vec_out_ready_o  (row_vec_out_ready),
      .vec_out_bytes_i  (vec_out_bytes_i),
      .vec_out_tag_i    (vec_out_tag_i),
      .wr_valid_o       (row_wr_valid),
      .wr_ready_i       (wr_ready_i),
      .wr_piece_o       (row_wr_piece)
  );

  // the row engine's RECIP of the length goes to lane 0, softmax uses all lanes
  assign share_valid = softmax ? soft_share_valid : row_share_valid;
  assign share_op    = softmax ? soft_share_op : gn_vec_pkg::SfuRecip;
  assign share_a     = softmax ? soft_share_a : {Lanes{row_share_a}};
  assign share_b     = softmax ? soft_share_b : '0;

  // The operator of the item picks the engine, and softmax groups leave the
  // row engine through their own lane port. Softmax hands RECIP(l) as the
  // weight scale, not the X scale, so that its product is rounded in the
  // lane FMA, the only lane rounding whose side reaches the output.
  assign unit_ready         = row_op ? row_unit_ready : element_unit_ready;
  assign pass_read_done     = row_op ? row_read_done : element_read_done;
  assign pass_busy          = element_busy || row_busy;
  assign pass_ecc_error     = element_ecc_error || row_ecc_error;
  assign pass_abuf_valid    = row_op ? row_abuf_req_valid : element_abuf_req_valid;
  assign pass_abuf_row      = row_op ? row_abuf_req_row : element_abuf_req_row;
  assign pass_abuf_banks    = row_op ? row_abuf_req_banks : element_abuf_req_banks;
  assign acc_req_valid_o    = row_op ? {1'b0, row_acc_req_valid} : element_acc_req_valid;
  assign acc_req_row_o      = row_op ? {BufRowBits'(0), row_acc_req_row} : element_acc_req_row;
  assign acc_req_banks_o    = row_op ? {BufBanks'(0), row_acc_req_banks} : element_acc_req_banks;
  assign vec_valid_o        = softmax ? soft_vec_valid : row_op ? row_vec_valid : element_vec_valid;
  assign vec_acc_o          = softmax ? soft_vec_acc : row_op ? row_vec_acc : element_vec_acc;
  assign vec_mask_o         = softmax ? soft_vec_mask : row_op ? row_vec_mask : element_vec_mask;
  assign vec_wscale_o       = softmax ? {Lanes{soft_vec_xscale}}
                              : row_op ? row_vec_wscale : element_vec_wscale;
  assign vec_resid_o        = row_op ? row_vec_resid : element_vec_resid;
  assign vec_tag_o          = softmax ? soft_vec_tag : row_op ? row_vec_tag : element_vec_tag;
  assign vec_ofmt_o         = row_op ? row_vec_ofmt : element_vec_ofmt;
  assign vec_residual_o     = row_op ? row_vec_residual : element_vec_residual;
  assign vec_xscale_o       = softmax ? gn_vec_pkg::Fp32One : row_op ? row_vec_xscale : element_vec_xscale;
  assign vec_oscale_o       = row_op ? row_vec_oscale : element_vec_oscale;
  assign vec_dexp_o         = softmax ? soft_vec_dexp : row_op ? row_vec_dexp : element_vec_dexp;
  assign vec_side_o         = row_op ? {Lanes{gn_vec_pkg::SideExact}} : element_vec_side;
  assign vec_wide_o         = vec.op inside {VopSoftmax, VopSoftmaxBlock, VopRmsnorm, VopLayernorm,
                                             VopSilu, VopGelu, VopRotary, VopDequant, VopAdd, VopMul};
  assign vec_out_ready_o    = row_op ? row_vec_out_ready : element_vec_out_ready;
  assign wr_valid_o         = row_op ? row_wr_valid : element_wr_valid;
  assign wr_piece_o         = row_op ? row_wr_piece : element_wr_piece;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign work_ready_o = state_q == StIdle;
  assign busy_o       = state_q != StIdle;
  assign abort_o      = state_q inside {StStop, StDrain};
  assign dma_clear_o  = state_q == StClear;
  assign evt_valid_o  = state_q == StEvent;
  assign evt_o        = '{
          cmd_id: work_q.cmd_id,
          error: failed_q,
          err_code: failed_q ? err_code_q : ErrNone,
          unsupported: unsupported_q,
          cancelled: cancelled_q && !failed_q,
          err_addr: failed_q ? err_addr_q : '0
      };

  // only the body and the sequence number decide the outcome
  logic unused_work;
  assign unused_work = ^{work_q.gemm, work_q.coll, work_q.dataflow, work_q.opcode, vec.in2_fmt,
                         vec.topk_all, vec.topk_k, vec.b_addr, position_addr[1:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_vector_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      work_valid_i && work_ready_o |-> work_i.opcode == OpVector);

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid_o |-> $onehot0({evt_o.error, evt_o.unsupported, evt_o.cancelled}));

  a_event_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_o |=> !evt_valid_o);

  a_two_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StRun |-> loaded_q - read_done_q <= CountBits'(2));

  a_pass_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StRun |-> passed_q <= loaded_q);

  // the state that formed the offered descriptor has not moved
  a_desc_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o |-> desc_ready && desc_o == desc_next);

  // a waiting descriptor is withdrawn only with the abort, which empties the DMA queue
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i |=> abort_o || (desc_valid_o && $stable(
      desc_o
  )));
`endif

endmodule
