// =============================================================================
// crw_dat_ibuf.sv : Ingress line buffer, one line per tracker
// =============================================================================

module crw_dat_ibuf
  import crw_pkg::*;
#(
    parameter  int unsigned Lines    = 48,
    localparam int unsigned IdxWidth = (Lines > 1) ? $clog2(Lines) : 1
) (
    input  logic     clk,
    input  logic     rst_n,
    // beat write
    input  logic     wr_valid_i,
    input  dbid_t    wr_idx_i,
    input  logic     wr_beat_i,
    input  beat_t    wr_data_i,
    input  beat_be_t wr_be_i,
    input  logic     wr_poison_i,
    // line read, two-cycle latency
    input  logic     rd_valid_i,
    input  dbid_t    rd_idx_i,
    output logic     rd_valid_o,
    output line_t    rd_data_o,
    output line_be_t rd_be_o,
    output logic     rd_poison_o,
    // error events of the data array, and the merged lane
    input  logic     arr_valid_i,
    input  err_evt_t arr_err_i,
    output logic     err_valid_o,
    output err_evt_t err_o
);

  // Writes are byte-masked, so each byte carries its own SECDED(13,8) code
  localparam int unsigned CodeData = 8;
  localparam int unsigned CheckWidth = crw_ecc_pkg::secded_check_bits(CodeData);
  localparam int unsigned ByteCodeW = CodeData + CheckWidth;
  localparam int unsigned BeatCodeW = BeatBytes * ByteCodeW;

  // The byte enables and poison of a beat form one SECDED(40,33) word in the same row
  localparam int unsigned InfoData = BeatBytes + 1;
  localparam int unsigned InfoCodeW = InfoData + crw_ecc_pkg::secded_check_bits(InfoData);
  localparam int unsigned BeatRowW = InfoCodeW + BeatCodeW;
  localparam int unsigned RowWidth = BeatsPerLine * BeatRowW;

  typedef struct packed {
    logic     poison;
    beat_be_t be;
  } beat_info_t;

  logic       [ IdxWidth-1:0] wr_row;
  logic       [ IdxWidth-1:0] rd_row;
  logic       [BeatCodeW-1:0] wr_code;
  logic       [BeatCodeW-1:0] beat_mask;
  logic       [InfoCodeW-1:0] wr_info_code;
  logic       [ RowWidth-1:0] wr_row_data;
  logic       [ RowWidth-1:0] wr_mask;
  logic       [ RowWidth-1:0] rd_row_data;
  beat_info_t                 rd_info      [BeatsPerLine];
  logic       [          1:0] rd_ce;
  logic       [          1:0] rd_ue;

  logic       [          1:0] rd_valid_q;
  dbid_t                      rd_idx_q     [           2];

  assign wr_row = IdxWidth'(wr_idx_i);
  assign rd_row = IdxWidth'(rd_idx_i);

  // ===========================================================================
  // Beat encoders
  // ===========================================================================

  crw_beat_enc #(
      .CodeData(CodeData)
  ) u_enc (
      .data_i(wr_data_i),
      .code_o(wr_code)
  );

  crw_secded_enc #(
      .DataWidth(InfoData)
  ) u_info_enc (
      .data_i({wr_poison_i, wr_be_i}),
      .code_o(wr_info_code)
  );

  // Byte enables expanded to the code bits of the written beat
  always_comb begin
    for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      beat_mask[ByteCodeW*byte_index+:ByteCodeW] = {ByteCodeW{wr_be_i[byte_index]}};
    end
  end

  // ===========================================================================
  // Data array
  // ===========================================================================

  // Beat 0 starts a new line, so it also writes the all-zero code word into the enables of beat 1,
  // which decodes clean with no byte enabled and no poison.
  assign wr_row_data = {wr_beat_i ? wr_info_code : InfoCodeW'(0), wr_code, wr_info_code, wr_code};
  assign wr_mask = wr_beat_i ?
      {{InfoCodeW{1'b1}}, beat_mask, InfoCodeW'(0), BeatCodeW'(0)} :
      {{InfoCodeW{1'b1}}, BeatCodeW'(0), {InfoCodeW{1'b1}}, beat_mask};

  crw_ram_1r1w #(
      .Depth(Lines),
      .Width(RowWidth)
  ) u_ram (
      .clk      (clk),
      .rd_req_i (rd_valid_i),
      .rd_addr_i(rd_row),
      .rd_data_o(rd_row_data),
      .wr_req_i (wr_valid_i),
      .wr_addr_i(wr_row),
      .wr_data_i(wr_row_data),
      .wr_mask_i(wr_mask)
  );

  // ===========================================================================
  // Beat decoders
  // ===========================================================================

  // The corrected enables select the bytes whose errors count, and a double-bit error in a byte
  // or in the enables poisons the line.
  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_dec
    logic [InfoCodeW-1:0] info_code;
    logic [BeatCodeW-1:0] byte_code;
    logic                 info_ce;
    logic                 info_ue;
    logic                 byte_ce;
    logic                 byte_ue;

    assign byte_code = rd_row_data[beat*BeatRowW+:BeatCodeW];
    assign info_code = rd_row_data[beat*BeatRowW+BeatCodeW+:InfoCodeW];

    /* verilator lint_off PINCONNECTEMPTY */  // the event carries no syndrome
    crw_secded_dec #(
        .DataWidth(InfoData)
    ) u_info_dec (
        .code_i    (info_code),
        .data_o    (rd_info[beat]),
        .syndrome_o(),
        .ce_o      (info_ce),
        .ue_o      (info_ue)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    crw_beat_dec #(
        .CodeData(CodeData)
    ) u_dec (
        .code_i   (byte_code),
        .word_en_i(rd_info[beat].be),
        .data_o   (rd_data_o[beat*BeatWidth+:BeatWidth]),
        .ce_o     (byte_ce),
        .ue_o     (byte_ue)
    );

    assign rd_ce[beat] = info_ce || byte_ce;
    assign rd_ue[beat] = info_ue || byte_ue;
    assign rd_be_o[beat*BeatBytes+:BeatBytes] = rd_info[beat].be;
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[0], rd_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    rd_idx_q[0] <= rd_idx_i;
    rd_idx_q[1] <= rd_idx_q[0];
  end

  assign rd_valid_o  = rd_valid_q[1];
  assign rd_poison_o = rd_info[0].poison || rd_info[1].poison || (rd_valid_q[1] && (|rd_ue));

  // ===========================================================================
  // Error events
  // ===========================================================================

  // Buffer errors share the data lane and wait for cycles that the data array
  // leaves free. In the slice the array reports at most every other cycle and
  // the buffer is read for at most one line per pass, which this queue covers.
  // The lane has no backpressure, so a faster error stream would overflow it.
  localparam int unsigned ErrDepth = 4;

  logic     buf_err_push;
  err_evt_t buf_err_push_data;
  logic     buf_err_full;
  logic     buf_err_empty;
  logic     buf_err_pop;
  err_evt_t buf_err_head;

  assign buf_err_push = rd_valid_q[1] && (|rd_ce || |rd_ue);

  always_comb begin
    buf_err_push_data     = '0;
    buf_err_push_data.src = ErrSrcDat;
    buf_err_push_data.sev = (|rd_ue) ? SevContained : SevCorrected;
    buf_err_push_data.set = err_set_t'(rd_idx_q[1]);
  end

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  crw_fifo #(
      .data_t(err_evt_t),
      .Depth (ErrDepth)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (buf_err_push),
      .push_data_i(buf_err_push_data),
      .full_o     (buf_err_full),
      .pop_i      (buf_err_pop),
      .pop_data_o (buf_err_head),
      .empty_o    (buf_err_empty),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign buf_err_pop = !buf_err_empty && !arr_valid_i;
  assign err_valid_o = arr_valid_i || !buf_err_empty;
  assign err_o       = arr_valid_i ? arr_err_i : buf_err_head;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_err_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) buf_err_push |-> !buf_err_full || buf_err_pop);
  a_wr_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> int'(wr_idx_i) < Lines);
  a_rd_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_i |-> int'(rd_idx_i) < Lines);

endmodule
