// =============================================================================
// tb_ras_model.sv : Register map reference model for the ras testbench
// =============================================================================

package tb_ras_model;

  import crw_pkg::*;

  localparam int unsigned Slices  = 8;
  localparam int unsigned Sources = 6;
  // Lanes 6 and 7 carry protocol errors beside lane 5
  localparam int unsigned Lanes   = 8;
  localparam int unsigned Parts   = 8;

  typedef struct {
    bit          valid;
    bit          overflow;
    int unsigned src;
    int unsigned sev;
    bit          addr_valid;
    longint      addr;
    int unsigned set;
    int unsigned way;
    int unsigned synd;
  } record_t;

  // One event on one lane
  typedef struct {
    bit          valid;
    int unsigned sev;
    bit          addr_valid;
    longint      addr;
    int unsigned set;
    int unsigned way;
    int unsigned synd;
  } event_t;

  // Errors of one source that found its error queue full
  typedef struct {
    int unsigned ce;
    int unsigned ue;
    bit          contained;
    bit          uncontained;
  } lost_t;

  // ===========================================================================
  // Model state, from the register map of the specification
  // ===========================================================================

  class ras_model;
    bit [31:0]   irq_status;
    bit [31:0]   irq_enable;
    bit [31:0]   snp_disable;
    bit [31:0]   part_cfg      [Parts];
    bit [31:0]   io_part;
    bit [31:0]   scrub_ctrl;
    bit [31:0]   scrub_interval;
    bit [31:0]   mnt_start_lo;
    bit [31:0]   mnt_start_hi;
    bit [31:0]   mnt_end_lo;
    bit [31:0]   mnt_end_hi;
    bit [31:0]   mnt_setway;
    bit [31:0]   mnt_cmd;
    bit          mnt_busy;
    bit          mnt_done;
    bit [7:0]    mnt_finished;
    bit          init_done;
    bit [31:0]   ce_thresh     [Sources];
    record_t     rec           [Slices];
    int unsigned ce            [Slices] [Sources];
    int unsigned ue            [Slices] [Sources];
    bit [31:0]   hn_cfg;

    // Values sampled when the last command started
    bit [31:0]   shadow_start_lo;
    bit [31:0]   shadow_start_hi;
    bit [31:0]   shadow_end_lo;
    bit [31:0]   shadow_end_hi;
    bit [31:0]   shadow_setway;
    int          starts;

    function new(bit [31:0] hn_cfg_value);
      hn_cfg = hn_cfg_value;
      reset();
    endfunction

    function void reset();
      irq_status     = 0;
      irq_enable     = 32'h00FF_FF00;
      snp_disable    = 0;
      foreach (part_cfg[p]) part_cfg[p] = 32'h0003_FFFF;
      io_part        = 0;
      scrub_ctrl     = 0;
      scrub_interval = 32'h0000_4000;
      mnt_start_lo   = 0;
      mnt_start_hi   = 0;
      mnt_end_lo     = 0;
      mnt_end_hi     = 0;
      mnt_setway     = 0;
      mnt_cmd        = 0;
      mnt_busy       = 0;
      mnt_done       = 0;
      mnt_finished   = 0;
      init_done      = 0;
      foreach (ce_thresh[e]) ce_thresh[e] = 0;
      foreach (rec[n]) rec[n] = '{default: 0};
      foreach (ce[n, e]) begin
        ce[n][e] = 0;
        ue[n][e] = 0;
      end
      starts = 0;
    endfunction

    // =========================================================================
    // Register access
    // =========================================================================

    static function bit [31:0] lane_mask(bit [3:0] strb);
      bit [31:0] mask;
      for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
      return mask;
    endfunction

    static function bit [31:0] rw(bit [31:0] old, bit [31:0] data, bit [3:0] strb,
                                  bit [31:0] field);
      bit [31:0] mask;
      mask = lane_mask(strb) & field;
      return (old & ~mask) | (data & mask);
    endfunction

    function bit [31:0] mnt_status();
      bit [31:0] value;
      value    = 0;
      value[0] = mnt_busy;
      value[1] = mnt_done;
      value[2] = init_done;
      for (int n = 0; n < Slices; n++) value[8+n] = mnt_busy && !mnt_finished[n];
      return value;
    endfunction

    // Returns 1 when the access completes with PSLVERR
    function bit read(bit [15:0] addr, output bit [31:0] data);
      int unsigned n;
      int unsigned off;
      data = 0;
      if (addr[1:0] != 0) return 1;
      if (addr >= 16'h1000 && addr < 16'h1000 + 16'h100 * Slices) begin
        n   = (addr - 16'h1000) / 16'h100;
        off = addr % 16'h100;
        case (off)
          'h00: begin
            data[7]   = rec[n].addr_valid;
            data[6:4] = rec[n].src;
            data[3:2] = rec[n].sev;
            data[1]   = rec[n].overflow;
            data[0]   = rec[n].valid;
          end
          'h04: data = rec[n].addr[31:0];
          'h08: data = rec[n].addr[47:32];
          'h0C: data = (rec[n].way << 16) | rec[n].set;
          'h10: data = rec[n].synd;
          default: begin
            if (off >= 'h20 && off < 'h20 + 4 * Sources) begin
              data = (ue[n][(off-'h20)/4] << 16) | ce[n][(off-'h20)/4];
            end else begin
              return 1;
            end
          end
        endcase
        return 0;
      end
      if (addr >= 16'h0100 && addr < 16'h0120) begin
        data = part_cfg[(addr-16'h0100)/4];
        return 0;
      end
      if (addr >= 16'h0300 && addr < 16'h0300 + 4 * Sources) begin
        data = ce_thresh[(addr-16'h0300)/4];
        return 0;
      end
      case (addr)
        16'h0000: data = 32'h484E_0100;
        16'h0004: data = hn_cfg;
        16'h0010: data = irq_status;
        16'h0014: data = irq_enable;
        16'h0020: data = snp_disable;
        16'h0120: data = io_part;
        16'h0140: data = scrub_ctrl;
        16'h0144: data = scrub_interval;
        16'h0200: data = mnt_start_lo;
        16'h0204: data = mnt_start_hi;
        16'h0208: data = mnt_end_lo;
        16'h020C: data = mnt_end_hi;
        16'h0210: data = mnt_setway;
        16'h0214: data = mnt_cmd;
        16'h0218: data = mnt_status();
        default: return 1;
      endcase
      return 0;
    endfunction

    // Returns 1 when the access completes with PSLVERR
    function bit write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] unused;
      bit [31:0] mask;
      int unsigned n;
      int unsigned off;
      int unsigned e;
      mask = lane_mask(strb);
      if (read(addr, unused)) return 1;
      if (addr >= 16'h1000) begin
        n   = (addr - 16'h1000) / 16'h100;
        off = addr % 16'h100;
        if (off == 'h00) begin
          if (mask[0] && data[0]) rec[n] = '{default: 0};
        end else if (off >= 'h20) begin
          e = (off - 'h20) / 4;
          ce[n][e] = rw(ce[n][e], data, strb, 32'h0000_FFFF);
          ue[n][e] = rw(ue[n][e] << 16, data, strb, 32'hFFFF_0000) >> 16;
        end
        return 0;
      end
      if (addr >= 16'h0100 && addr < 16'h0120) begin
        part_cfg[(addr-16'h0100)/4] = rw(part_cfg[(addr-16'h0100)/4], data, strb, 32'h0003_FFFF);
        return 0;
      end
      if (addr >= 16'h0300 && addr < 16'h0300 + 4 * Sources) begin
        ce_thresh[(addr-16'h0300)/4] = rw(ce_thresh[(addr-16'h0300)/4], data, strb, 32'h0000_FFFF);
        return 0;
      end
      case (addr)
        16'h0010: irq_status &= ~(data & mask);
        16'h0014: irq_enable = rw(irq_enable, data, strb, 32'h01FF_FFFF);
        16'h0020: snp_disable |= data & mask & 32'h0000_FFFF;
        16'h0120: io_part = rw(io_part, data, strb, 32'h0000_0707);
        16'h0140: scrub_ctrl = rw(scrub_ctrl, data, strb, 32'h0000_0001);
        16'h0144: scrub_interval = rw(scrub_interval, data, strb, 32'h00FF_FFFF);
        16'h0200: mnt_start_lo = rw(mnt_start_lo, data, strb, 32'hFFFF_FFC0);
        16'h0204: mnt_start_hi = rw(mnt_start_hi, data, strb, 32'h0000_FFFF);
        16'h0208: mnt_end_lo = rw(mnt_end_lo, data, strb, 32'hFFFF_FFC0);
        16'h020C: mnt_end_hi = rw(mnt_end_hi, data, strb, 32'h0000_FFFF);
        16'h0210: mnt_setway = rw(mnt_setway, data, strb, 32'h070F_07FF);
        16'h0214: begin
          if (strb[0] && data[3:0] != 0) begin
            if (mnt_busy || data[3:0] > 7) return 1;
            mnt_cmd         = data[3:0];
            mnt_busy        = 1;
            mnt_done        = 0;
            mnt_finished    = 0;
            shadow_start_lo = mnt_start_lo;
            shadow_start_hi = mnt_start_hi;
            shadow_end_lo   = mnt_end_lo;
            shadow_end_hi   = mnt_end_hi;
            shadow_setway   = mnt_setway;
            starts++;
          end
        end
        default: ;
      endcase
      return 0;
    endfunction

    // =========================================================================
    // Events
    // =========================================================================

    // Events of one cycle in one slice. The record takes the most severe, and
    // of those the lowest source.
    function void log_cycle(int unsigned n, event_t lanes[Lanes]);
      int count;
      int pick;
      int src;
      count = 0;
      pick  = -1;
      for (int e = 0; e < Lanes; e++) begin
        if (!lanes[e].valid) continue;
        src = (e < Sources) ? e : Sources - 1;
        count++;
        if (pick < 0 || lanes[e].sev > lanes[pick].sev) pick = e;
        if (lanes[e].sev == 0) begin
          if (ce[n][src] != 16'hFFFF) begin
            ce[n][src]++;
            if (ce_thresh[src] != 0 && ce[n][src] == ce_thresh[src]) irq_status[n] = 1;
          end
        end else begin
          if (ue[n][src] != 16'hFFFF) ue[n][src]++;
          if (lanes[e].sev == 1) irq_status[8+n] = 1;
          else irq_status[16+n] = 1;
        end
      end
      if (count == 0) return;
      if (rec[n].valid) begin
        rec[n].overflow = 1;
      end else begin
        rec[n] = '{
            valid: 1,
            overflow: count > 1,
            src: (pick < Sources) ? pick : Sources - 1,
            sev: lanes[pick].sev,
            addr_valid: lanes[pick].addr_valid,
            addr: lanes[pick].addr_valid ? lanes[pick].addr : 0,
            set: lanes[pick].set,
            way: lanes[pick].way,
            synd: lanes[pick].synd
        };
      end
    endfunction

    // Events and lost errors of one cycle in one slice. A lost bundle counts
    // all its errors, and as a record candidate it follows the event of its
    // own source and carries no location.
    function void log_cycle_lost(int unsigned n, event_t lanes[Lanes], lost_t lost[Sources]);
      int count;
      int pick_sev;
      bit picked;
      record_t pick_rec;
      count = 0;
      picked = 0;
      pick_sev = -1;
      for (int cand = 0; cand < Lanes + Sources; cand++) begin
        bit      is_lost;
        int      e;
        int      src;
        int      sev;
        record_t cand_rec;
        is_lost = (cand < 2 * Sources) && (cand % 2 == 1);
        e       = (cand < 2 * Sources) ? cand / 2 : cand - Sources;
        src     = (e < Sources) ? e : Sources - 1;
        if (is_lost) begin
          if (lost[src].ce == 0 && lost[src].ue == 0) continue;
          count += lost[src].ce + lost[src].ue;
          sev = lost[src].uncontained ? 2 : (lost[src].contained ? 1 : 0);
          cand_rec = '{
              valid: 1,
              overflow: 0,
              src: src,
              sev: sev,
              addr_valid: 0,
              addr: 0,
              set: 0,
              way: 0,
              synd: 8'h80
          };
          for (int k = 0; k < lost[src].ce; k++) count_ce(n, src);
          for (int k = 0; k < lost[src].ue; k++) if (ue[n][src] != 16'hFFFF) ue[n][src]++;
          if (lost[src].contained) irq_status[8+n] = 1;
          if (lost[src].uncontained) irq_status[16+n] = 1;
        end else begin
          if (!lanes[e].valid) continue;
          count++;
          sev = lanes[e].sev;
          cand_rec = '{
              valid: 1,
              overflow: 0,
              src: src,
              sev: sev,
              addr_valid: lanes[e].addr_valid,
              addr: lanes[e].addr_valid ? lanes[e].addr : 0,
              set: lanes[e].set,
              way: lanes[e].way,
              synd: lanes[e].synd
          };
          if (sev == 0) begin
            count_ce(n, src);
          end else begin
            if (ue[n][src] != 16'hFFFF) ue[n][src]++;
            if (sev == 1) irq_status[8+n] = 1;
            else irq_status[16+n] = 1;
          end
        end
        if (!picked || sev > pick_sev) begin
          picked   = 1;
          pick_sev = sev;
          pick_rec = cand_rec;
        end
      end
      if (count == 0) return;
      if (rec[n].valid) begin
        rec[n].overflow = 1;
      end else begin
        rec[n] = pick_rec;
        rec[n].overflow = count > 1;
      end
    endfunction

    function void count_ce(int unsigned n, int src);
      if (ce[n][src] != 16'hFFFF) begin
        ce[n][src]++;
        if (ce_thresh[src] != 0 && ce[n][src] == ce_thresh[src]) irq_status[n] = 1;
      end
    endfunction

    function void slice_done(int unsigned n);
      if (!mnt_busy) return;
      mnt_finished[n] = 1;
      if (mnt_finished == 8'hFF) begin
        mnt_busy = 0;
        mnt_done = 1;
        irq_status[24] = 1;
      end
    endfunction

    function bit irq();
      return (irq_status & irq_enable) != 0;
    endfunction

  endclass

endpackage
