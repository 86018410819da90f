// =============================================================================
// tb_pipe_pkg.sv : Home pipeline testbench types and data patterns
// =============================================================================

package tb_pipe_pkg;
  import crw_pkg::*;

  // Small tag array, full tracker and memory counts
  localparam cfg_t TbCfg = '{
      NumCores     : 16,
      NumIo        : 2,
      NumSlices    : 8,
      LlcSets      : 64,
      LlcWays      : 4,
      SfSets       : 64,
      SfWays       : 4,
      TrkWb        : 8,
      TrkVic       : 4,
      TrkIo        : 4,
      TrkGen       : 32,
      AckWait      : 8,
      MemRd        : 32,
      MemWr        : 16,
      NumParts     : 8,
      SnpTimeout   : 64,
      XbarReqDepth : 4,
      XbarRspDepth : 4,
      XbarDatDepth : 8,
      XbarSnpDepth : 4
  };

  localparam int unsigned NumTrk = TbCfg.TrkGen + TbCfg.TrkWb + TbCfg.TrkIo + TbCfg.TrkVic;
  localparam int unsigned SetWidth = $clog2(TbCfg.LlcSets);
  localparam int unsigned NumSets = TbCfg.LlcSets;
  localparam int unsigned NumWays = TbCfg.LlcWays;

  // Depth of the pipe's queue of memory reads not yet taken by the memory master
  localparam int unsigned PipeRdqDepth = 4;

  // Initial memory contents, a function of the line address
  function automatic line_t init_line(line_addr_t line);
    line_t           data;
    longint unsigned state;
    state = longint'(line) * 64'h9e3779b97f4a7c15 + 64'h632be59bd9b4e019;
    for (int word = 0; word < WordsPerLine; word++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      data[WordWidth*word+:WordWidth] = state;
    end
    return data;
  endfunction

  function automatic llc_set_t set_of_line(line_addr_t line);
    return llc_set_t'(line[SetWidth-1:0]);
  endfunction

  function automatic line_t random_line();
    line_t data;
    for (int word = 0; word < LineWidth / 32; word++) begin
      data[32*word+:32] = $urandom();
    end
    return data;
  endfunction

endpackage
