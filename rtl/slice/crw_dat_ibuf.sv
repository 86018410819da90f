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
  localparam int unsigned RowWidth = BeatsPerLine * BeatCodeW;

  logic     [ IdxWidth-1:0] wr_row;
  logic     [ IdxWidth-1:0] rd_row;
  logic     [BeatCodeW-1:0] wr_code;
  logic     [BeatCodeW-1:0] beat_mask;
  logic     [ RowWidth-1:0] wr_row_data;
  logic     [ RowWidth-1:0] wr_mask;
  logic     [ RowWidth-1:0] rd_row_data;
  logic     [          1:0] rd_ce;
  logic     [          1:0] rd_ue;

  // Byte enables and poison per beat
  beat_be_t                 be_q        [Lines] [BeatsPerLine];
  logic                     poison_q    [Lines] [BeatsPerLine];

  logic     [          1:0] rd_valid_q;
  line_be_t                 rd_be_q     [    2];
  logic                     rd_poison_q [    2];
  dbid_t                    rd_idx_q    [    2];

  assign wr_row = IdxWidth'(wr_idx_i);
  assign rd_row = IdxWidth'(rd_idx_i);

  // ===========================================================================
  // Data array
  // ===========================================================================

  crw_beat_enc #(
      .CodeData(CodeData)
  ) u_enc (
      .data_i(wr_data_i),
      .code_o(wr_code)
  );

  // Byte enables expanded to the code bits of the written beat
  always_comb begin
    for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      beat_mask[ByteCodeW*byte_index+:ByteCodeW] = {ByteCodeW{wr_be_i[byte_index]}};
    end
  end

  assign wr_row_data = {wr_code, wr_code};
  assign wr_mask = wr_beat_i ? {beat_mask, BeatCodeW'(0)} : {BeatCodeW'(0), beat_mask};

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

  // Corrected on read, and poisoned on a double-bit error in an enabled byte
  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_dec
    crw_beat_dec #(
        .CodeData(CodeData)
    ) u_dec (
        .code_i   (rd_row_data[beat*BeatCodeW+:BeatCodeW]),
        .word_en_i(rd_be_q[1][beat*BeatBytes+:BeatBytes]),
        .data_o   (rd_data_o[beat*BeatWidth+:BeatWidth]),
        .ce_o     (rd_ce[beat]),
        .ue_o     (rd_ue[beat])
    );
  end

  // ===========================================================================
  // Byte enables and poison
  // ===========================================================================

  // Beat 0 starts a new line, so the other beat's enables are cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < Lines; line++) begin
        for (int beat = 0; beat < BeatsPerLine; beat++) begin
          be_q[line][beat]     <= '0;
          poison_q[line][beat] <= 1'b0;
        end
      end
    end else if (wr_valid_i) begin
      be_q[wr_row][wr_beat_i]     <= wr_be_i;
      poison_q[wr_row][wr_beat_i] <= wr_poison_i;
      if (!wr_beat_i) begin
        be_q[wr_row][1]     <= '0;
        poison_q[wr_row][1] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  // Flops are sampled in the read cycle, matching the array's old-row read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[0], rd_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    rd_be_q[0]     <= {be_q[rd_row][1], be_q[rd_row][0]};
    rd_poison_q[0] <= poison_q[rd_row][0] || poison_q[rd_row][1];
    rd_idx_q[0]    <= rd_idx_i;
    rd_be_q[1]     <= rd_be_q[0];
    rd_poison_q[1] <= rd_poison_q[0];
    rd_idx_q[1]    <= rd_idx_q[0];
  end

  assign rd_valid_o  = rd_valid_q[1];
  assign rd_be_o     = rd_be_q[1];
  assign rd_poison_o = rd_poison_q[1] || (rd_valid_q[1] && (|rd_ue));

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
