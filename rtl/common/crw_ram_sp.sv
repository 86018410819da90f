// =============================================================================
// crw_ram_sp.sv : One-port RAM wrapper, one- or two-cycle read
// =============================================================================

module crw_ram_sp #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 32,
    // without it the read is one cycle, from the macro's own output register
    // through the row mux
    parameter  bit          OutputReg = 1'b1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] array_rdata;

`ifdef SYNTHESIS

  // ===========================================================================
  // ASAP7 fakeram7 tiling
  // ===========================================================================

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NumKinds = 9;
  localparam int unsigned KindWidth = $clog2(NumKinds);

  typedef logic [KindWidth-1:0] kind_t;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned cost;
  } macro_t;

  // Cost is the footprint with a 2 um placement halo, in square microns
  localparam macro_t Macros[NumKinds] = '{
      '{depth: 128, width: 64, cost: 530},
      '{depth: 2048, width: 39, cost: 4151},
      '{depth: 256, width: 256, cost: 3278},
      '{depth: 256, width: 32, cost: 569},
      '{depth: 256, width: 34, cost: 595},
      '{depth: 64, width: 21, cost: 145},
      '{depth: 64, width: 25, cost: 171},
      '{depth: 64, width: 256, cost: 1892},
      '{depth: 64, width: 28, cost: 186}
  };

  function automatic int unsigned tiles_of(kind_t kind);
    return ((Depth + Macros[kind].depth - 1) / Macros[kind].depth) *
        ((Width + Macros[kind].width - 1) / Macros[kind].width);
  endfunction

  function automatic kind_t best_kind();
    kind_t best;
    best = '0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (tiles_of(kind_t'(kind)) * Macros[kind].cost < tiles_of(best) * Macros[best].cost) begin
        best = kind_t'(kind);
      end
    end
    return best;
  endfunction

  if (Depth * Width <= FlopLimit) begin : gen_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk) begin
      if (req_i && !we_i) begin
        array_rdata <= mem[addr_i];
      end
    end

  end else begin : gen_macros
    localparam int unsigned Kind = int'(best_kind());
    localparam int unsigned MacroDepth = Macros[Kind].depth;
    localparam int unsigned MacroWidth = Macros[Kind].width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0]                      wdata_pad;
    logic [           Rows-1:0][Cols*MacroWidth-1:0] rdata_rows;
    logic [ MacroAddrWidth-1:0]                      macro_addr;
    logic [       RowWidth-1:0]                      row;

    assign wdata_pad  = (Cols * MacroWidth)'(wdata_i);
    assign macro_addr = MacroAddrWidth'(addr_i);

    if (Rows > 1) begin : gen_row
      logic [Rows-1:0] row_sel_q;

      assign row = addr_i[AddrWidth-1:MacroAddrWidth];

      // Row of the last read, one-hot, so the output mux maps to and-or cells
      // rather than to a binary mux per bit
      always_ff @(posedge clk) begin
        if (req_i && !we_i) begin
          row_sel_q <= Rows'(1) << row;
        end
      end

      always_comb begin
        array_rdata = '0;
        for (int unsigned r = 0; r < Rows; r++) begin
          array_rdata |= Width'(rdata_rows[r]) & {Width{row_sel_q[r]}};
        end
      end
    end else begin : gen_one_row
      assign row         = '0;
      assign array_rdata = Width'(rdata_rows[0]);
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_r
      logic ce;
      assign ce = req_i && (row == RowWidth'(r));
      for (genvar c = 0; c < Cols; c++) begin : gen_c
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_rows[r][c*MacroWidth+:MacroWidth] = rd;
        case (Kind)
          0: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end
  end

`else

  // ===========================================================================
  // Simulation model
  // ===========================================================================

  // Fixed scope name, so that testbenches reach the injector. The model is
  // the two-port one, used one port at a time.
  if (1) begin : gen_model
    crw_ram_1r1w_model #(
        .Depth(Depth),
        .Width(Width)
    ) u_model (
        .clk      (clk),
        .rd_en_i  (req_i && !we_i),
        .rd_addr_i(addr_i),
        .rd_data_o(array_rdata),
        .wr_en_i  (req_i && we_i),
        .wr_addr_i(addr_i),
        .wr_data_i(wdata_i),
        .wr_mask_i('1)
    );
  end

`endif

  // Output register, data path
  if (OutputReg) begin : gen_out_reg
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      rdata_q <= array_rdata;
    end

    assign rdata_o = rdata_q;
  end else begin : gen_no_out_reg
    assign rdata_o = array_rdata;
  end

endmodule
