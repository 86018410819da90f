// =============================================================================
// crw_sf_err.sv : Snoop filter error events
// =============================================================================

module crw_sf_err
  import crw_pkg::*;
#(
    parameter  int unsigned Ways       = 16,
    parameter  int unsigned SetWidth   = 12,
    parameter  int unsigned TagWidth   = 30,
    parameter  int unsigned CheckWidth = 7,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned Kinds      = 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // errors of one pass, per way: tag code, presence and owner parity
    input  logic                                    push_i,
    input  logic     [SetWidth-1:0]                 set_i,
    input  logic     [    Ways-1:0][  TagWidth-1:0] tag_i,
    input  logic     [    Ways-1:0][     Kinds-1:0] kind_i,
    input  logic     [    Ways-1:0]                 ue_i,
    input  logic     [    Ways-1:0][CheckWidth-1:0] syndrome_i,
    // one event per cycle
    output logic                                    err_valid_o,
    output err_evt_t                                err_o
);

  localparam int unsigned KindTag = 0;
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned SyndromeWidth = $bits(err_o.syndrome);

  typedef struct packed {
    logic [SetWidth-1:0]             set;
    logic [Ways-1:0][TagWidth-1:0]   tag;
    logic [Ways-1:0]                 ue;
    logic [Ways-1:0][CheckWidth-1:0] syndrome;
  } record_t;

  record_t                 push_record;
  record_t                 head;
  logic     [WayWidth-1:0] pick_way;
  logic     [   Kinds-1:0] pick_kind;
  err_evt_t                event_d;
  err_sev_e                push_sev;

  assign push_record = '{set: set_i, tag: tag_i, ue: ue_i, syndrome: syndrome_i};

  // A record is lost whole, so it is counted by its most severe error
  assign push_sev = (ue_i != '0) ? SevUncontained : SevCorrected;

  crw_err_queue #(
      .data_t(record_t),
      .Ways  (Ways),
      .Kinds (Kinds),
      .Depth (Depth),
      .Source(ErrSrcSf)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push_i),
      .kind_i     (kind_i),
      .data_i     (push_record),
      .push_sev_i (push_sev),
      .head_o     (head),
      .pick_way_o (pick_way),
      .pick_kind_o(pick_kind),
      .event_i    (event_d),
      .err_valid_o(err_valid_o),
      .err_o      (err_o)
  );

  // A double-bit tag error leaves no trusted address
  always_comb begin
    event_d            = '0;
    event_d.src        = ErrSrcSf;
    event_d.set        = err_set_t'(head.set);
    event_d.way        = llc_way_t'(pick_way);
    event_d.sev        = SevCorrected;
    event_d.addr_valid = 1'b1;
    event_d.addr       = addr_t'({head.tag[pick_way], head.set, LineOffWidth'(0)});
    if (pick_kind[KindTag]) begin
      event_d.syndrome = SyndromeWidth'(head.syndrome[pick_way]);
      if (head.ue[pick_way]) begin
        event_d.sev        = SevUncontained;
        event_d.addr_valid = 1'b0;
        event_d.addr       = '0;
      end
    end
  end

endmodule
