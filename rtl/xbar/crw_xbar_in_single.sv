// =============================================================================
// crw_xbar_in_single.sv : Crossbar input buffer with its credit return
// =============================================================================

module crw_xbar_in_single #(
    parameter type         data_t  = logic,
    parameter int unsigned Depth   = 4,
    parameter int unsigned NumDest = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                arrival_valid_i,
    input  data_t               arrival_i,
    input  logic  [NumDest-1:0] arrival_dest_i,
    input  logic                arrival_last_i,
    input  logic  [NumDest-1:0] allow_i,
    input  logic  [NumDest-1:0] busy_i,
    output logic  [NumDest-1:0] req_o,
    output data_t               req_data_o,
    output logic                req_last_o,
    input  logic                gnt_i,
    // credits start when enabled and follow every message or beat taken
    input  logic                credit_enable_i,
    output logic                credit_o,
    // sender gone: a started message with no beat left here ends
    input  logic                stop_i,
    output logic  [NumDest-1:0] cut_o
);

  logic  [        1:0] consumed;
  logic  [NumDest-1:0] left_unused;
  logic  [NumDest-1:0] req2_unused;
  data_t               data2_unused;
  logic                last2_unused;

  crw_xbar_in #(
      .data_t   (data_t),
      .Depth    (Depth),
      .NumDest  (NumDest),
      .DualOffer(1'b0)
  ) u_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .arrival_valid_i(arrival_valid_i),
      .arrival_i      (arrival_i),
      .arrival_dest_i (arrival_dest_i),
      .arrival_last_i (arrival_last_i),
      .allow_i        (allow_i),
      .busy_i         (busy_i),
      .req_o          (req_o),
      .req_data_o     (req_data_o),
      .req_last_o     (req_last_o),
      .gnt_i          (gnt_i),
      .req2_o         (req2_unused),
      .req2_data_o    (data2_unused),
      .req2_last_o    (last2_unused),
      .gnt2_i         (1'b0),
      .consumed_o     (consumed),
      .left_o         (left_unused),
      .stop_i         (stop_i),
      .cut_o          (cut_o)
  );

  crw_credit_init #(
      .Depth(Depth)
  ) u_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (credit_enable_i),
      .consumed_i(consumed[0]),
      .credit_o  (credit_o)
  );

  logic unused_second;
  assign unused_second = ^{req2_unused, data2_unused, last2_unused, consumed[1], left_unused};

endmodule
