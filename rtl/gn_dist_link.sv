// ============================================================================
// gn_dist_link.sv : router streams of one PU for a collective
// ============================================================================

module gn_dist_link
  import gn_pkg::*;
  import gn_cmd_pkg::*;
#(
    parameter gn_cfg_t     Cfg = GnCfgFull,
    parameter int unsigned Pu  = 0
) (
    input  gn_opcode_e                        opcode_i,
    input  gn_coll_plan_t                     plan_i,
    input  logic            [            3:0] steps_i,
    output gn_link_stream_t [LinkStreams-1:0] stream_o,
    output logic                              member_o,
    output logic                              root_o
);

  localparam int unsigned NumPu = Cfg.num_pu;
  localparam int unsigned Width = Cfg.mesh_width;
  localparam int unsigned Rows = NumPu / Width;
  localparam int unsigned Pos = chain_pos(NumPu, Width, Pu);
  localparam int unsigned Column = Pu % Width;
  localparam int unsigned Row = Pu / Width;

  localparam gn_link_port_e Next = port_to(Width, Pu, chain_pu(NumPu, Width, (Pos + 1) % NumPu));
  localparam gn_link_port_e Prev = port_to(
      Width, Pu, chain_pu(NumPu, Width, (Pos + NumPu - 1) % NumPu)
  );

  // chain positions below and above this PU
  localparam logic [MaxPu-1:0] BelowMe = MaxPu'((33'd1 << Pos) - 1);
  localparam logic [MaxPu-1:0] AboveMe = MaxPu'(((33'd1 << NumPu) - 1) & ~((33'd1 << (Pos + 1)) - 1));

  // ==========================================================================
  // Positions between this PU and the root
  // ==========================================================================

  logic [MaxPu-1:0] root_below;
  logic [MaxPu-1:0] root_above;
  logic [MaxPu-1:0] up_span;
  logic [MaxPu-1:0] down_span;
  logic             is_root;
  logic             member;
  logic             before_up;
  logic             before_down;
  logic             any_above;
  logic             any_below;
  logic             after_root;
  logic             before_root;

  assign root_below  = MaxPu'((17'd1 << plan_i.root_pos) - 17'd1);
  assign root_above  = MaxPu'((33'd1 << NumPu) - 1) & ~MaxPu'((17'd2 << plan_i.root_pos) - 17'd1);

  // Stream 0 runs up the ring into the root and stream 1 down it. A member
  // heads its stream when no member lies between it and the root against
  // the flow.
  assign up_span     = after_root ? (root_above & BelowMe) : (root_above | BelowMe);
  assign down_span   = before_root ? (AboveMe & root_below) : (AboveMe | root_below);

  assign is_root     = (plan_i.root == 4'(Pu));
  assign member      = plan_i.members[Pu];
  assign before_up   = (plan_i.ring & up_span) != '0;
  assign before_down = (plan_i.ring & down_span) != '0;
  assign any_above   = (plan_i.ring & AboveMe) != '0;
  assign any_below   = (plan_i.ring & BelowMe) != '0;
  assign after_root  = root_above[Pos];
  assign before_root = root_below[Pos];

  // ==========================================================================
  // Streams by collective
  // ==========================================================================

  function automatic gn_link_stream_t stream(
      input gn_link_role_e role, input gn_link_port_e in_port, input gn_link_port_e out_port,
      input logic [LinkBlockBits-1:0] blocks);
    return '{role: role, in_port: in_port, out_port: out_port, blocks: blocks};
  endfunction

  localparam gn_link_stream_t Idle = '{
      role: LinkRoleIdle,
      in_port: LinkPortNone,
      out_port: LinkPortNone,
      blocks: '0
  };

  gn_link_stream_t [LinkStreams-1:0] reduce;
  gn_link_stream_t [LinkStreams-1:0] bcast;
  gn_link_stream_t [LinkStreams-1:0] shift;

  // REDUCE
  always_comb begin
    reduce = {LinkStreams{Idle}};
    if (plan_i.single) begin
      if (is_root) begin
        reduce[0] = stream(LinkRoleLoop, LinkPortNone, LinkPortNone, 4'd1);
        reduce[1] = stream(LinkRoleLoop, LinkPortNone, LinkPortNone, 4'd1);
      end
    end else if (is_root) begin
      reduce[0] = stream(LinkRoleAddSink, Prev, LinkPortNone, 4'd1);
      reduce[1] = stream(LinkRoleAddSink, Next, LinkPortNone, 4'd1);
    end else begin
      if (member && before_up) reduce[0] = stream(LinkRoleAdd, Prev, Next, 4'd1);
      else if (member) reduce[0] = stream(LinkRoleSource, LinkPortNone, Next, 4'd1);
      else if (before_up) reduce[0] = stream(LinkRoleForward, Prev, Next, 4'd1);
      if (member && before_down) reduce[1] = stream(LinkRoleAdd, Next, Prev, 4'd1);
      else if (member) reduce[1] = stream(LinkRoleSource, LinkPortNone, Prev, 4'd1);
      else if (before_down) reduce[1] = stream(LinkRoleForward, Next, Prev, 4'd1);
    end
    if (!plan_i.halves[0]) reduce[0] = Idle;
    if (!plan_i.halves[1]) reduce[1] = Idle;
  end

  // BROADCAST on the open chain, outwards from the source
  always_comb begin
    bcast = {LinkStreams{Idle}};
    if (is_root) begin
      if (any_above) bcast[0] = stream(LinkRoleSource, LinkPortNone, Next, 4'd1);
      if (any_below) bcast[1] = stream(LinkRoleSource, LinkPortNone, Prev, 4'd1);
    end else if (after_root) begin
      if (member && any_above) bcast[0] = stream(LinkRoleCopy, Prev, Next, 4'd1);
      else if (member) bcast[0] = stream(LinkRoleSink, Prev, LinkPortNone, 4'd1);
      else if (any_above) bcast[0] = stream(LinkRoleForward, Prev, Next, 4'd1);
    end else if (before_root) begin
      if (member && any_below) bcast[1] = stream(LinkRoleCopy, Next, Prev, 4'd1);
      else if (member) bcast[1] = stream(LinkRoleSink, Next, LinkPortNone, 4'd1);
      else if (any_below) bcast[1] = stream(LinkRoleForward, Next, Prev, 4'd1);
    end
  end

  // SHIFT on the ring, the mesh rows or the mesh columns
  gn_link_port_e ahead;
  gn_link_port_e behind;
  logic          first;
  logic          last;
  logic          forward_dir;
  int unsigned   place;
  int unsigned   group;

  always_comb begin
    place = (plan_i.topo == 2'd2) ? Row : Column;
    group = (plan_i.topo == 2'd2) ? Rows : Width;
    ahead = (plan_i.topo == 2'd2) ? LinkPortSouth : LinkPortEast;
    behind = (plan_i.topo == 2'd2) ? LinkPortNorth : LinkPortWest;
    forward_dir = !plan_i.dir;
    if (plan_i.dir) begin
      ahead  = (plan_i.topo == 2'd2) ? LinkPortNorth : LinkPortWest;
      behind = (plan_i.topo == 2'd2) ? LinkPortSouth : LinkPortEast;
    end
    first = forward_dir ? (place == 0) : (place == group - 1);
    last  = forward_dir ? (place == group - 1) : (place == 0);

    shift = {LinkStreams{Idle}};
    if (plan_i.topo == 2'd0) begin
      if (member) begin
        shift[0] = stream(LinkRoleSource, LinkPortNone, plan_i.dir ? Prev : Next, steps_i);
        shift[1] = stream(LinkRoleSink, plan_i.dir ? Next : Prev, LinkPortNone, steps_i);
      end else begin
        shift[0] =
            stream(LinkRoleForward, plan_i.dir ? Next : Prev, plan_i.dir ? Prev : Next, steps_i);
      end
    end else if (first) begin
      shift[0] = stream(LinkRoleSource, LinkPortNone, ahead, steps_i);
      shift[1] = stream(LinkRoleSink, ahead, LinkPortNone, steps_i);
    end else if (last) begin
      shift[0] = stream(LinkRoleSource, LinkPortNone, behind, steps_i);
      shift[1] = stream(LinkRoleSink, behind, LinkPortNone, steps_i);
    end else begin
      shift[0] = stream(LinkRoleSource, LinkPortNone, ahead, steps_i);
      shift[1] = stream(LinkRoleSink, behind, LinkPortNone, steps_i);
      shift[2] = stream(LinkRoleForward, ahead, behind, steps_i);
    end
  end

  always_comb begin
    case (opcode_i)
      OpReduce:    stream_o = reduce;
      OpBroadcast: stream_o = bcast;
      OpShift:     stream_o = shift;
      OpGemm:      stream_o = shift;
      default:     stream_o = {LinkStreams{Idle}};
    endcase
  end

  assign member_o = member;
  assign root_o   = is_root && (opcode_i == OpReduce || opcode_i == OpBroadcast);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // a stream with a head takes no input, a tail sends nothing, Idle carries nothing
  always_comb begin
    for (int index = 0; index < LinkStreams; index++) begin
      a_idle_empty :
      assert (stream_o[index].role != LinkRoleIdle || stream_o[index].blocks == '0);
      a_head_no_input :
      assert (!(stream_o[index].role inside {LinkRoleSource, LinkRoleLoop}) ||
              stream_o[index].in_port == LinkPortNone);
      a_tail_no_output :
      assert (!(stream_o[index].role inside {LinkRoleSink, LinkRoleAddSink, LinkRoleLoop}) ||
              stream_o[index].out_port == LinkPortNone);
    end
  end

  initial begin
    assert ((Rows == 1 && Width == 2) || (Rows % 2 == 0 && Width >= 2))
    else $error("the chain needs one row of two PUs or an even number of rows");
    assert (Next != LinkPortNone && Prev != LinkPortNone)
    else $error("chain neighbours of PU %0d are not mesh neighbours", Pu);
  end
`endif

endmodule
