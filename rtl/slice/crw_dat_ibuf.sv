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
    // buffer error of the read
    output logic     err_valid_o,
    output err_evt_t err_o
);

  // Writes are byte-masked, so each byte carries its own SECDED(13,8) code.
  // The enables and poison of a beat share one SECDED code of their own.
  localparam int unsigned CodeData = 8;
  localparam int unsigned CheckWidth = crw_ecc_pkg::secded_check_bits(CodeData);
  localparam int unsigned ByteCodeW = CodeData + CheckWidth;
  localparam int unsigned BeatCodeW = BeatBytes * ByteCodeW;
  localparam int unsigned TagData = BeatBytes + 1;
  localparam int unsigned TagCheckW = crw_ecc_pkg::secded_check_bits(TagData);
  localparam int unsigned TagCodeW = TagData + TagCheckW;
  localparam int unsigned SlotWidth = BeatCodeW + TagCodeW;
  localparam int unsigned RowWidth = BeatsPerLine * SlotWidth;

  typedef logic [TagData-1:0] beat_tag_t;

  logic      [    IdxWidth-1:0] wr_row;
  logic      [    IdxWidth-1:0] rd_row;
  logic      [   BeatCodeW-1:0] wr_code;
  logic      [    TagCodeW-1:0] wr_tag_code;
  logic      [   BeatCodeW-1:0] beat_mask;
  logic      [   SlotWidth-1:0] slot_mask;
  logic      [    RowWidth-1:0] wr_row_data;
  logic      [    RowWidth-1:0] wr_mask;
  logic      [    RowWidth-1:0] rd_row_data;
  beat_tag_t [BeatsPerLine-1:0] rd_tag;
  logic      [BeatsPerLine-1:0] rd_tag_ce;
  logic      [BeatsPerLine-1:0] rd_tag_ue;
  logic      [BeatsPerLine-1:0] rd_ce;
  logic      [BeatsPerLine-1:0] rd_ue;
  logic      [BeatsPerLine-1:0] beat_ce;
  logic      [BeatsPerLine-1:0] beat_ue;
  logic      [BeatsPerLine-1:0] beat_poison;
  beat_be_t  [BeatsPerLine-1:0] beat_be;

  // Beats written since reset, per line
  logic      [BeatsPerLine-1:0] written_q   [Lines];

  logic      [             1:0] rd_valid_q;
  logic      [BeatsPerLine-1:0] rd_written_q[    2];
  dbid_t                        rd_idx_q    [    2];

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

  crw_secded_enc #(
      .DataWidth(TagData)
  ) u_tag_enc (
      .data_i({wr_poison_i, wr_be_i}),
      .code_o(wr_tag_code)
  );

  // Byte enables expanded to the code bits of the written beat
  always_comb begin
    for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      beat_mask[ByteCodeW*byte_index+:ByteCodeW] = {ByteCodeW{wr_be_i[byte_index]}};
    end
  end

  assign slot_mask   = {{TagCodeW{1'b1}}, beat_mask};
  assign wr_row_data = {wr_tag_code, wr_code, wr_tag_code, wr_code};
  assign wr_mask     = wr_beat_i ? {slot_mask, SlotWidth'(0)} : {SlotWidth'(0), slot_mask};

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

  // A beat not written since reset, or cleared by a later beat 0, reads as
  // no enables and no poison, whatever its row holds.
  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_dec
    logic [TagCheckW-1:0] tag_syndrome;

    crw_secded_dec #(
        .DataWidth(TagData)
    ) u_tag_dec (
        .code_i    (rd_row_data[beat*SlotWidth+BeatCodeW+:TagCodeW]),
        .data_o    (rd_tag[beat]),
        .syndrome_o(tag_syndrome),
        .ce_o      (rd_tag_ce[beat]),
        .ue_o      (rd_tag_ue[beat])
    );

    assign beat_be[beat]     = rd_written_q[1][beat] ? rd_tag[beat][BeatBytes-1:0] : '0;
    assign beat_poison[beat] = rd_written_q[1][beat] && rd_tag[beat][BeatBytes];

    crw_beat_dec #(
        .CodeData(CodeData)
    ) u_dec (
        .code_i   (rd_row_data[beat*SlotWidth+:BeatCodeW]),
        .word_en_i(beat_be[beat]),
        .data_o   (rd_data_o[beat*BeatWidth+:BeatWidth]),
        .ce_o     (rd_ce[beat]),
        .ue_o     (rd_ue[beat])
    );

    assign beat_ce[beat] = rd_ce[beat] || (rd_written_q[1][beat] && rd_tag_ce[beat]);
    assign beat_ue[beat] = rd_ue[beat] || (rd_written_q[1][beat] && rd_tag_ue[beat]);

    logic unused_syndrome;
    assign unused_syndrome = ^tag_syndrome;
  end

  // ===========================================================================
  // Written beats
  // ===========================================================================

  // Beat 0 starts a new line, so the other beat is forgotten.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < Lines; line++) begin
        written_q[line] <= '0;
      end
    end else if (wr_valid_i) begin
      written_q[wr_row][wr_beat_i] <= 1'b1;
      if (!wr_beat_i) begin
        written_q[wr_row][1] <= 1'b0;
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
    rd_written_q[0] <= written_q[rd_row];
    rd_idx_q[0]     <= rd_idx_i;
    rd_written_q[1] <= rd_written_q[0];
    rd_idx_q[1]     <= rd_idx_q[0];
  end

  // An enable or poison bit that cannot be corrected poisons the line
  assign rd_valid_o  = rd_valid_q[1];
  assign rd_be_o     = {beat_be[1], beat_be[0]};
  assign rd_poison_o = rd_valid_q[1] && ((|beat_poison) || (|beat_ue));

  // ===========================================================================
  // Error events
  // ===========================================================================

  always_comb begin
    err_o     = '0;
    err_o.src = ErrSrcDat;
    err_o.sev = (|beat_ue) ? SevContained : SevCorrected;
    err_o.set = err_set_t'(rd_idx_q[1]);
  end

  assign err_valid_o = rd_valid_q[1] && (|beat_ce || |beat_ue);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_wr_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> int'(wr_idx_i) < Lines);
  a_rd_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_i |-> int'(rd_idx_i) < Lines);

endmodule
