// =============================================================================
// crw_io_wdata.sv : I/O bridge WriteData sender
// =============================================================================

module crw_io_wdata
  import crw_pkg::*;
#(
    parameter  int unsigned WrSlots   = 16,
    localparam int unsigned SlotWidth = $clog2(WrSlots)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  node_id_t                  node_i,
    // DBID from the home
    input  logic                      dbid_valid_i,
    input  logic      [SlotWidth-1:0] dbid_slot_i,
    input  dbid_t                     dbid_i,
    input  node_id_t                  dbid_src_i,
    input  txn_id_t                   dbid_txn_i,
    // slot reads, byte enables and poison in the cycle, data two cycles later
    output logic                      rd_valid_o,
    output logic      [SlotWidth-1:0] rd_slot_o,
    output logic                      rd_beat_o,
    input  beat_be_t                  rd_be_i,
    input  logic                      rd_poison_i,
    input  beat_t                     rd_data_i,
    // slot freed after its second beat
    output logic                      free_valid_o,
    output logic      [SlotWidth-1:0] free_slot_o,
    // WriteData
    input  logic                      dat_credit_i,
    output logic                      dat_take_o,
    output logic                      dat_valid_o,
    output dat_flit_t                 dat_o
);

  localparam int unsigned CountWidth = $clog2(WrSlots + 1);

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    dbid_t                dbid;
    node_id_t             tgt;
    txn_id_t              txn;
  } dbid_rec_t;

  typedef struct packed {
    dbid_rec_t rec;
    logic      beat;
    beat_be_t  be;
    logic      poison;
  } send_side_t;

  // ===========================================================================
  // DBID queue
  // ===========================================================================

  logic                       dbid_empty;
  logic                       dbid_full;
  dbid_rec_t                  dbid_head;
  logic      [CountWidth-1:0] dbid_count_unused;
  logic                       send_beat_q;
  logic                       send;

  crw_fifo #(
      .data_t(dbid_rec_t),
      .Depth (WrSlots)
  ) u_dbid (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (dbid_valid_i),
      .push_data_i('{slot: dbid_slot_i, dbid: dbid_i, tgt: dbid_src_i, txn: dbid_txn_i}),
      .full_o     (dbid_full),
      .pop_i      (send && send_beat_q),
      .pop_data_o (dbid_head),
      .empty_o    (dbid_empty),
      .count_o    (dbid_count_unused)
  );

  assign send         = !dbid_empty && dat_credit_i;
  assign dat_take_o   = send;
  assign rd_valid_o   = send;
  assign rd_slot_o    = dbid_head.slot;
  assign rd_beat_o    = send_beat_q;
  assign free_valid_o = send && send_beat_q;
  assign free_slot_o  = dbid_head.slot;

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  logic       send_valid_q[2];
  send_side_t send_q      [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_beat_q     <= 1'b0;
      send_valid_q[0] <= 1'b0;
      send_valid_q[1] <= 1'b0;
    end else begin
      if (send) begin
        send_beat_q <= !send_beat_q;
      end
      send_valid_q[0] <= send;
      send_valid_q[1] <= send_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
    send_q[0] <= '{rec: dbid_head, beat: send_beat_q, be: rd_be_i, poison: rd_poison_i};
    send_q[1] <= send_q[0];
  end

  always_comb begin
    dat_o        = '0;
    dat_o.op     = DatWriteData;
    dat_o.src    = node_i;
    dat_o.tgt    = send_q[1].rec.tgt;
    dat_o.txn    = send_q[1].rec.txn;
    dat_o.dbid   = send_q[1].rec.dbid;
    dat_o.state  = StI;
    dat_o.beat   = send_q[1].beat;
    dat_o.last   = send_q[1].beat;
    dat_o.poison = send_q[1].poison;
    dat_o.cancel = 1'b0;
    dat_o.err    = RespOk;
    dat_o.be     = send_q[1].be;
    dat_o.data   = rd_data_i;
  end

  assign dat_valid_o = send_valid_q[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_dbid_room :
  assert property (@(posedge clk) disable iff (!rst_n) dbid_valid_i |-> !dbid_full);
  a_send_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_take_o |-> dat_credit_i);

  if (WrSlots != 2 ** SlotWidth) begin : g_bad_depth
    $error("crw_io_wdata: the slot count must be a power of two");
  end

endmodule
