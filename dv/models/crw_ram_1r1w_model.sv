// =============================================================================
// crw_ram_1r1w_model.sv : 1R1W bit-mask RAM model with bit-flip injector
// =============================================================================

module crw_ram_1r1w_model #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic [    Width-1:0] wr_mask_i
);

  localparam int unsigned Chunks = (Width + 63) / 64;
  localparam int unsigned BitWidth = (Width > 1) ? $clog2(Width) : 1;

  // ===========================================================================
  // Array and injector state
  // ===========================================================================

  logic            [Width-1:0] mem         [Depth];
  int unsigned                 flip_every;
  int unsigned                 flip_seed;
  int unsigned                 flip_count;
  longint unsigned             flip_state;
  longint unsigned             fill_state;
  bit                          flip_single;
  string                       flip_kind;
  string                       flip_skip;
  int                          flip_slice;
  int unsigned                 ram_index;
  logic            [Width-1:0] snapshot    [   ];

  // Flipped bits not yet overwritten, by row
  logic            [Width-1:0] pending     [int unsigned];

  function automatic longint unsigned name_hash(string name);
    longint unsigned hash;
    hash = 64'hcbf29ce484222325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h100000001b3;
    end
    return hash;
  endfunction

  function automatic longint unsigned xorshift(longint unsigned state);
    longint unsigned next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  initial begin
    flip_every  = 0;
    flip_seed   = 1;
    flip_count  = 0;
    ram_index   = crw_ram_fault_pkg::register_ram($sformatf("%m"), Depth, Width);
    flip_kind   = crw_ram_fault_pkg::kind_of($sformatf("%m"));
    flip_slice  = crw_ram_fault_pkg::slice_of($sformatf("%m"));
    flip_every  = crw_ram_fault_pkg::rate_of(flip_kind);
    if ($value$plusargs("ram_flip_skip=%s", flip_skip) &&
        crw_ram_fault_pkg::has($sformatf("%m"), flip_skip)) begin
      flip_every = 0;
    end
    flip_single = $test$plusargs("ram_flip_single");
    void'($value$plusargs("ram_flip_seed=%d", flip_seed));
    if ($test$plusargs("ram_list")) begin
      $display("RAM %m kind %s slice %0d depth %0d width %0d flip every %0d", flip_kind,
               flip_slice, Depth, Width, flip_every);
    end
    flip_state = name_hash($sformatf("%m")) ^ (longint'(flip_seed) * 64'h9e3779b97f4a7c15);
    if (flip_state == 0) begin
      flip_state = 64'h1;
    end
    fill_state = ~flip_state;
  end

  // ===========================================================================
  // Testbench access
  // ===========================================================================

  task automatic flip_bit(input logic [AddrWidth-1:0] addr, input logic [BitWidth-1:0] bit_index);
    mem[addr][bit_index] = ~mem[addr][bit_index];
    if (!pending.exists(int'(addr))) pending[int'(addr)] = '0;
    pending[int'(addr)][bit_index] ^= 1'b1;
    if (pending[int'(addr)] == '0) pending.delete(int'(addr));
    flip_count++;
    crw_ram_fault_pkg::count_planted(ram_index);
  endtask

  // Flips, snapshots and diffs posted through crw_ram_fault_pkg
  always @(negedge clk) begin
    if (crw_ram_fault_pkg::pending() != 0) serve_requests();
  end

  task automatic serve_requests();
    crw_ram_fault_pkg::request_t entry;
    while (crw_ram_fault_pkg::take(
        ram_index, entry
    )) begin
      case (entry.op)
        crw_ram_fault_pkg::RamFlip: begin
          for (int flip = 0; flip < entry.count && flip < crw_ram_fault_pkg::MaxBits; flip++) begin
            if (entry.row < Depth && entry.bits[flip] < Width) begin
              flip_bit(AddrWidth'(entry.row), BitWidth'(entry.bits[flip]));
            end
          end
        end
        crw_ram_fault_pkg::RamSnapshot: begin
          snapshot = new[Depth];
          foreach (mem[row]) snapshot[row] = mem[row];
        end
        default: begin
          foreach (mem[row]) begin
            if (snapshot.size() == Depth && mem[row] !== snapshot[row]) begin
              for (int bit_index = 0; bit_index < Width; bit_index++) begin
                if (mem[row][bit_index] !== snapshot[row][bit_index]) begin
                  crw_ram_fault_pkg::add_change(ram_index, row, bit_index);
                end
              end
            end
          end
        end
      endcase
    end
  endtask

  // ===========================================================================
  // Ports
  // ===========================================================================

  // A read and a write of one row in the same cycle return the old row.
  // The output takes random bits in a cycle that follows no read.
  /* verilator lint_off BLKSEQ */  // model array is also written by flip_bit
  always @(posedge clk) begin
    logic [   Width-1:0] fill;
    logic [   Width-1:0] row;
    logic [BitWidth-1:0] flip_index;
    bit                  fresh;
    if (rd_en_i) begin
      fresh = 0;
      row = mem[rd_addr_i];
      if (pending.exists(int'(rd_addr_i))) begin
        crw_ram_fault_pkg::count_reread(flip_kind, flip_slice);
      end
      flip_state = xorshift(flip_state);
      if ((flip_every != 0) && ((flip_state % longint'(flip_every)) == 0) &&
          !crw_ram_fault_pkg::hold()) begin
        flip_state = xorshift(flip_state);
        flip_index = BitWidth'(flip_state % longint'(Width));
        if (flip_single && pending.exists(int'(rd_addr_i))) begin
          crw_ram_fault_pkg::count_skip(flip_kind, flip_slice);
        end else begin
          row[flip_index] ^= 1'b1;
          mem[rd_addr_i] = row;
          if (!pending.exists(int'(rd_addr_i))) pending[int'(rd_addr_i)] = '0;
          pending[int'(rd_addr_i)][flip_index] ^= 1'b1;
          flip_count++;
          fresh = 1;
          crw_ram_fault_pkg::count_flip(ram_index, flip_kind, flip_slice);
        end
      end
      if (pending.exists(int'(rd_addr_i))) begin
        crw_ram_fault_pkg::note_read(ram_index, int'(rd_addr_i),
                                     $countones(pending[int'(rd_addr_i)]), fresh);
      end
      rd_data_o <= row;
    end else begin
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        fill_state = xorshift(fill_state);
        fill = Width'({fill, fill_state});
      end
      rd_data_o <= fill;
    end
    if (wr_en_i) begin
      mem[wr_addr_i] = (mem[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      if (pending.exists(int'(wr_addr_i))) begin
        pending[int'(wr_addr_i)] &= ~wr_mask_i;
        if (pending[int'(wr_addr_i)] == '0) pending.delete(int'(wr_addr_i));
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
