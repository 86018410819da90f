// =============================================================================
// crw_io_pkg.sv : I/O bridge burst decode and beat addressing
// =============================================================================

package crw_io_pkg;

  import crw_pkg::*;

  localparam int unsigned LineCountWidth = 8;
  localparam int unsigned WrapMaskWidth = 9;
  localparam int unsigned WrapLinesWidth = 3;
  localparam int unsigned MaxSize = 5;
  localparam int unsigned FixedMaxLen = 15;
  localparam int unsigned LaneWidth = 5;

  typedef logic [LineCountWidth-1:0] line_count_t;

  // Beat address bits below the line pair, enough to step a beat and see it leave its line
  typedef logic [LineOffWidth:0] beat_pos_t;

  // Decoded burst, held from address acceptance to its response
  typedef struct packed {
    axi_id_t                   id;
    addr_t                     addr;
    logic [7:0]                len;
    logic [2:0]                size;
    axi_burst_e                burst;
    logic                      malformed;
    line_count_t               lines;
    logic [WrapMaskWidth-1:0]  wrap_mask;
    logic [WrapLinesWidth-1:0] wrap_lines;
    logic                      revisit;
  } io_burst_t;

  // Each helper reads only some fields of the address or burst it is given
  /* verilator lint_off UNUSEDSIGNAL */

  // ===========================================================================
  // Burst decode
  // ===========================================================================

  function automatic logic burst_malformed(axi_ax_t ax);
    logic wrap_len_ok;
    logic wrap_aligned;
    wrap_len_ok  = ax.len inside {8'd1, 8'd3, 8'd7, 8'd15};
    wrap_aligned = (ax.addr[LaneWidth-1:0] & LaneWidth'((1 << ax.size) - 1)) == '0;
    case (ax.burst)
      AxiBurstFixed: return (ax.size > 3'(MaxSize)) || (ax.len > 8'(FixedMaxLen));
      AxiBurstIncr:  return ax.size > 3'(MaxSize);
      AxiBurstWrap:  return (ax.size > 3'(MaxSize)) || !wrap_len_ok || !wrap_aligned;
      default:       return 1'b1;
    endcase
  endfunction

  function automatic io_burst_t burst_decode(axi_ax_t ax);
    io_burst_t          decoded;
    logic        [12:0] span;
    logic        [12:0] wrap_bytes;
    addr_t              aligned;
    addr_t              last_beat;
    line_count_t        delta;
    decoded.id = ax.id;
    decoded.addr = ax.addr;
    decoded.len = ax.len;
    decoded.size = ax.size;
    decoded.burst = ax.burst;
    decoded.malformed = burst_malformed(ax);
    span = 13'(ax.len) << ax.size;
    wrap_bytes = (13'(ax.len) + 13'd1) << ax.size;
    aligned = ax.addr & ~addr_t'((1 << ax.size) - 1);
    last_beat = aligned + addr_t'(span);
    delta = last_beat[LineOffWidth+:LineCountWidth] - ax.addr[LineOffWidth+:LineCountWidth];
    decoded.wrap_mask = WrapMaskWidth'(wrap_bytes - 13'd1);
    decoded.wrap_lines = (wrap_bytes > 13'(LineBytes)) ?
        WrapLinesWidth'((wrap_bytes >> LineOffWidth) - 13'd1) : '0;
    decoded.revisit    = (ax.burst == AxiBurstWrap) && (wrap_bytes > 13'(LineBytes)) &&
        (ax.addr[LineOffWidth-1:0] != '0);
    case (ax.burst)
      AxiBurstFixed: decoded.lines = line_count_t'(ax.len) + 1'b1;
      AxiBurstWrap:  decoded.lines = line_count_t'(decoded.wrap_lines) + 1'b1;
      default:       decoded.lines = delta + 1'b1;
    endcase
    if (decoded.malformed) begin
      decoded.lines = '0;
    end
    return decoded;
  endfunction

  // ===========================================================================
  // Beat and line stepping
  // ===========================================================================

  function automatic addr_t beat_next(addr_t addr, io_burst_t burst);
    addr_t aligned;
    addr_t stepped;
    addr_t wrap_mask;
    aligned   = addr & ~addr_t'((1 << burst.size) - 1);
    stepped   = aligned + addr_t'(1 << burst.size);
    wrap_mask = addr_t'(burst.wrap_mask);
    case (burst.burst)
      AxiBurstFixed: return addr;
      AxiBurstWrap:  return (addr & ~wrap_mask) | (stepped & wrap_mask);
      default:       return stepped;
    endcase
  endfunction

  function automatic line_addr_t line_next(line_addr_t line, io_burst_t burst);
    line_addr_t wrap_mask;
    wrap_mask = line_addr_t'(burst.wrap_lines);
    case (burst.burst)
      AxiBurstFixed: return line;
      AxiBurstWrap:  return (line & ~wrap_mask) | ((line + 1'b1) & wrap_mask);
      default:       return line + 1'b1;
    endcase
  endfunction

  // Byte lanes of one beat: from the beat address up to the next size boundary
  function automatic beat_be_t beat_lanes(addr_t addr, logic [2:0] size);
    logic     [LaneWidth-1:0] low;
    logic     [LaneWidth-1:0] high;
    beat_be_t                 lanes;
    low  = addr[LaneWidth-1:0];
    high = addr[LaneWidth-1:0] | LaneWidth'((1 << size) - 1);
    for (int lane = 0; lane < BeatBytes; lane++) begin
      lanes[lane] = (LaneWidth'(lane) >= low) && (LaneWidth'(lane) <= high);
    end
    return lanes;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
