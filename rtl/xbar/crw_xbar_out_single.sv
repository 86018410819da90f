// =============================================================================
// crw_xbar_out_single.sv : Crossbar output without secondary offers
// =============================================================================

module crw_xbar_out_single #(
    parameter type         data_t      = logic,
    parameter int unsigned NumIn       = 8,
    parameter int unsigned CreditWidth = 5
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic  [      NumIn-1:0] req_i,
    input  data_t                   data_i        [NumIn],
    input  logic  [      NumIn-1:0] last_i,
    output logic  [      NumIn-1:0] gnt_o,
    output logic  [      NumIn-1:0] allow_o,
    output logic  [      NumIn-1:0] busy_o,
    input  logic  [      NumIn-1:0] cut_i,
    input  logic                    enable_i,
    input  logic                    sink_i,
    input  logic                    credit_i,
    output logic  [CreditWidth-1:0] credit_count_o,
    output logic                    valid_o,
    output data_t                   data_o
);

  logic [NumIn-1:0] gnt2_unused;

  crw_xbar_out #(
      .data_t     (data_t),
      .NumIn      (NumIn),
      .CreditWidth(CreditWidth),
      .NumSecond  (0)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_i         (req_i),
      .data_i        (data_i),
      .last_i        (last_i),
      .gnt_o         (gnt_o),
      .req2_i        ('0),
      .data2_i       (data_i),
      .last2_i       ('1),
      .alt_i         ('0),
      .gnt2_o        (gnt2_unused),
      .allow_o       (allow_o),
      .busy_o        (busy_o),
      .cut_i         (cut_i),
      .fill_i        (data_o),
      .enable_i      (enable_i),
      .sink_i        (sink_i),
      .credit_i      (credit_i),
      .credit_count_o(credit_count_o),
      .valid_o       (valid_o),
      .data_o        (data_o)
  );

  logic unused_second;
  assign unused_second = ^gnt2_unused;

endmodule
