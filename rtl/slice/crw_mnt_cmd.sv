// =============================================================================
// crw_mnt_cmd.sv : Maintenance command walks of one slice
// =============================================================================

module crw_mnt_cmd
  import crw_pkg::*;
#(
    parameter cfg_t Cfg       = CrwCfgFull,
    parameter type  mnt_req_t = crw_pkg::mnt_req_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [SliceIdWidth-1:0] slice_id_i,
    // command from the register block, held while it runs
    input  logic                    start_i,
    input  mnt_op_e                 op_i,
    input  line_addr_t              first_i,
    input  line_addr_t              last_i,
    input  logic [SliceIdWidth-1:0] slice_i,
    input  llc_set_t                set_i,
    input  llc_way_t                way_i,
    // victim-pool tracker request
    output logic                    req_valid_o,
    output mnt_req_t                req_o,
    input  logic                    req_ready_i,
    input  logic                    live_i,
    // status
    output logic                    busy_o,
    output logic                    done_o
);

  localparam int unsigned GroupWidth = LineAddrWidth - SliceIdWidth;
  localparam int unsigned SfSetWidth = $clog2(Cfg.SfSets);

  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [SfSetWidth-1:0] walk_set_t;

  typedef enum logic [2:0] {
    CmdIdle    = 3'd0,
    CmdRange   = 3'd1,
    CmdSetWay  = 3'd2,
    CmdWalk    = 3'd3,
    CmdSfDrain = 3'd4,
    CmdDrain   = 3'd5
  } cmd_state_e;

  function automatic mnt_pass_e first_kind(mnt_op_e op);
    unique case (op)
      MntCleanRange:     return MntPassClean;
      MntInvRange:       return MntPassInv;
      MntCleanInvRange:  return MntPassCleanInv;
      MntCleanSetWay:    return MntPassWayClean;
      MntInvSetWay:      return MntPassWayInv;
      MntCleanInvSetWay: return MntPassWayCleanInv;
      MntFlush:          return MntPassSfWalk;
      default:           return MntPassNone;
    endcase
  endfunction

  function automatic addr_t set_addr(walk_set_t set);
    return addr_t'({set, LineOffWidth'(0)});
  endfunction

  cmd_state_e state_q;
  mnt_pass_e  kind_q;
  group_t     group_q;
  walk_set_t  set_q;
  logic       req_valid_q;
  mnt_req_t   req_q;
  logic       req_free;

  assign req_free = !req_valid_q || req_ready_i;

  // ===========================================================================
  // Range walk
  // ===========================================================================

  // Each aligned group of eight lines holds exactly one line of every slice,
  // because the low hash field is the group offset itself
  group_t          first_group;
  group_t          last_group;
  line_addr_t      range_line;
  logic            range_in;
  logic            range_last;

  assign first_group = first_i[LineAddrWidth-1:SliceIdWidth];
  assign last_group  = last_i[LineAddrWidth-1:SliceIdWidth];
  assign range_line  = {group_q, slice_id_i ^ slice_hash(addr_t'({group_q, 3'b000, 6'b0}))};
  assign range_in    = (range_line >= first_i) && (range_line <= last_i);
  assign range_last  = (group_q == last_group);

  // ===========================================================================
  // Walk state
  // ===========================================================================

  // The flush walks every filter set and then every LLC set
  logic walk_last;

  assign walk_last = (kind_q == MntPassSfWalk) ? (set_q == walk_set_t'(Cfg.SfSets - 1)) :
                                                 (set_q == walk_set_t'(Cfg.LlcSets - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= CmdIdle;
      kind_q      <= MntPassNone;
      group_q     <= '0;
      set_q       <= '0;
      req_valid_q <= 1'b0;
      req_q       <= '0;
      done_o      <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (req_valid_q && req_ready_i) begin
        req_valid_q <= 1'b0;
      end

      unique case (state_q)
        CmdIdle: begin
          if (start_i) begin
            kind_q  <= first_kind(op_i);
            group_q <= first_group;
            set_q   <= '0;
            unique case (op_i)
              MntCleanRange, MntInvRange, MntCleanInvRange: begin
                state_q <= (last_i < first_i) ? CmdDrain : CmdRange;
              end
              MntCleanSetWay, MntInvSetWay, MntCleanInvSetWay: begin
                state_q <= (slice_i == slice_id_i) ? CmdSetWay : CmdDrain;
              end
              MntFlush: state_q <= CmdWalk;
              default:  state_q <= CmdDrain;
            endcase
          end
        end

        CmdRange: begin
          if (req_free) begin
            req_valid_q <= range_in;
            req_q       <= '{kind: kind_q, addr: addr_t'({range_line, 6'b0}), way: '0};
            group_q     <= group_q + 1'b1;
            if (range_last) begin
              state_q <= CmdDrain;
            end
          end
        end

        CmdSetWay: begin
          if (req_free) begin
            req_valid_q <= 1'b1;
            req_q <= '{kind: kind_q, addr: set_addr(walk_set_t'(set_i)), way: way_i};
            state_q <= CmdDrain;
          end
        end

        CmdWalk: begin
          if (req_free) begin
            req_valid_q <= 1'b1;
            req_q       <= '{kind: kind_q, addr: set_addr(set_q), way: '0};
            set_q       <= set_q + 1'b1;
            if (walk_last) begin
              state_q <= (kind_q == MntPassSfWalk) ? CmdSfDrain : CmdDrain;
            end
          end
        end

        // The LLC walk starts once every entry of the filter walk is invalidated
        CmdSfDrain: begin
          if (!req_valid_q && !live_i) begin
            kind_q  <= MntPassLlcWalk;
            set_q   <= '0;
            state_q <= CmdWalk;
          end
        end

        CmdDrain: begin
          if (!req_valid_q && !live_i) begin
            state_q <= CmdIdle;
            done_o  <= 1'b1;
          end
        end

        default: state_q <= CmdIdle;
      endcase
    end
  end

  // Reduced builds take fewer set bits than the port carries
  logic unused_set;
  assign unused_set = ^set_i;

  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;
  assign busy_o      = (state_q != CmdIdle);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> state_q == CmdIdle);
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |=> !done_o);
  a_walk_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CmdWalk |-> kind_q inside {MntPassSfWalk, MntPassLlcWalk});
  a_range_in_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_o && (req_o.kind inside {MntPassClean, MntPassInv, MntPassCleanInv}) |->
      slice_hash(req_o.addr) == slice_id_i);

endmodule
