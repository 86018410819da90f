// =============================================================================
// crw_ram_1r1w.sv : 1R1W bit-mask RAM wrapper, two-cycle read
// =============================================================================

module crw_ram_1r1w #(
    parameter  int unsigned Depth       = 64,
    parameter  int unsigned Width       = 32,
    // register-file macros at any size, for a shallow wide store whose flop
    // build would be mostly read mux (synthesis build only)
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          ForceMacros = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AddrWidth   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic [    Width-1:0] wr_mask_i
);

  logic [Width-1:0] array_rdata;
  logic [Width-1:0] rd_data_q;

`ifdef SYNTHESIS

  // ===========================================================================
  // ASAP7 fakeregfile tiling
  // ===========================================================================

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindWidth = $clog2(NumKinds);

  typedef logic [KindWidth-1:0] kind_t;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned cost;
  } macro_t;

  // Cost is the footprint with a 2 um placement halo, in square microns
  localparam macro_t Macros[NumKinds] = '{
      '{depth: 128, width: 64, cost: 465},
      '{depth: 64, width: 64, cost: 396},
      '{depth: 32, width: 46, cost: 210}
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

  if (!ForceMacros && (Depth * Width <= FlopLimit)) begin : gen_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_req_i) begin
        mem[wr_addr_i] <= (mem[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    always_ff @(posedge clk) begin
      if (rd_req_i) begin
        array_rdata <= mem[rd_addr_i];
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
    logic [Cols*MacroWidth-1:0]                      wmask_pad;
    logic [           Rows-1:0][Cols*MacroWidth-1:0] rdata_rows;
    logic [ MacroAddrWidth-1:0]                      macro_rd_addr;
    logic [ MacroAddrWidth-1:0]                      macro_wr_addr;
    logic [       RowWidth-1:0]                      rd_row;
    logic [       RowWidth-1:0]                      wr_row;
    logic [       RowWidth-1:0]                      rd_row_q;

    assign wdata_pad     = (Cols * MacroWidth)'(wr_data_i);
    assign wmask_pad     = (Cols * MacroWidth)'(wr_mask_i);
    assign macro_rd_addr = MacroAddrWidth'(rd_addr_i);
    assign macro_wr_addr = MacroAddrWidth'(wr_addr_i);

    if (Rows > 1) begin : gen_row
      assign rd_row = rd_addr_i[AddrWidth-1:MacroAddrWidth];
      assign wr_row = wr_addr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : gen_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Row of the last read, for the output mux
    always_ff @(posedge clk) begin
      if (rd_req_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign array_rdata = Width'(rdata_rows[rd_row_q]);

    for (genvar r = 0; r < Rows; r++) begin : gen_r
      logic ren;
      logic wen;
      assign ren = rd_req_i && (rd_row == RowWidth'(r));
      assign wen = wr_req_i && (wr_row == RowWidth'(r));
      for (genvar c = 0; c < Cols; c++) begin : gen_c
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] wm;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign wm = wmask_pad[c*MacroWidth+:MacroWidth];
        assign rdata_rows[r][c*MacroWidth+:MacroWidth] = rd;
        case (Kind)
          0: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (macro_rd_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (macro_wr_addr),
                .wdata_in (wd),
                .wmask_in (wm)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (macro_rd_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (macro_wr_addr),
                .wdata_in (wd),
                .wmask_in (wm)
            );
          end
          default:
          begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (macro_rd_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (macro_wr_addr),
                .wdata_in (wd),
                .wmask_in (wm)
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

  // Fixed scope name, so that testbenches reach the injector
  if (1) begin : gen_model
    crw_ram_1r1w_model #(
        .Depth(Depth),
        .Width(Width)
    ) u_model (
        .clk      (clk),
        .rd_en_i  (rd_req_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(array_rdata),
        .wr_en_i  (wr_req_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .wr_mask_i(wr_mask_i)
    );
  end

`endif

  // Output register, data path
  always_ff @(posedge clk) begin
    rd_data_q <= array_rdata;
  end

  assign rd_data_o = rd_data_q;

endmodule
