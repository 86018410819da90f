// =============================================================================
// crw_ref_regs.svh : Reference model of the APB register map
// =============================================================================

class crw_ref_regs;
  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [ApbDataWidth-1:0] reg_data_t;

  typedef struct {
    string     name;
    reg_data_t reset;
    reg_data_t rw;
    reg_data_t w1c;
    reg_data_t hw;
  } reg_def_t;

  // Expected read of one register; bits outside care are not checked
  typedef struct {
    bit        slverr;
    reg_data_t value;
    reg_data_t care;
  } expect_t;

  // ===========================================================================
  // Offsets and field positions
  // ===========================================================================

  localparam reg_addr_t HnId          = 16'h0000;
  localparam reg_addr_t HnCfg         = 16'h0004;
  localparam reg_addr_t IrqStatus     = 16'h0010;
  localparam reg_addr_t IrqEnable     = 16'h0014;
  localparam reg_addr_t SnpDisable    = 16'h0020;
  localparam reg_addr_t PartCfgBase   = 16'h0100;
  localparam reg_addr_t IoPart        = 16'h0120;
  localparam reg_addr_t ScrubCtrl     = 16'h0140;
  localparam reg_addr_t ScrubInterval = 16'h0144;
  localparam reg_addr_t MntStartLo    = 16'h0200;
  localparam reg_addr_t MntStartHi    = 16'h0204;
  localparam reg_addr_t MntEndLo      = 16'h0208;
  localparam reg_addr_t MntEndHi      = 16'h020C;
  localparam reg_addr_t MntSetWay     = 16'h0210;
  localparam reg_addr_t MntCmd        = 16'h0214;
  localparam reg_addr_t MntStatus     = 16'h0218;
  localparam reg_addr_t CeThreshBase  = 16'h0300;
  localparam reg_addr_t ErrBase       = 16'h1000;
  localparam reg_addr_t ErrStride     = 16'h0100;
  localparam reg_addr_t ErrStatusOff  = 16'h0000;
  localparam reg_addr_t ErrAddrLoOff  = 16'h0004;
  localparam reg_addr_t ErrAddrHiOff  = 16'h0008;
  localparam reg_addr_t ErrLocOff     = 16'h000C;
  localparam reg_addr_t ErrSyndOff    = 16'h0010;
  localparam reg_addr_t ErrCountOff   = 16'h0020;

  localparam int unsigned IrqMntDone  = 24;
  localparam int unsigned IrqUncont   = 16;
  localparam int unsigned IrqUncorr   = 8;
  localparam int unsigned IrqCe       = 0;

  localparam reg_data_t MntBusy       = 32'h0000_0001;
  localparam reg_data_t MntDone       = 32'h0000_0002;
  localparam reg_data_t MntInitDone   = 32'h0000_0004;
  localparam reg_data_t MntSliceBusy  = 32'h0000_FF00;

  localparam int unsigned CountMax    = 16'hFFFF;

  // ===========================================================================
  // State
  // ===========================================================================

  reg_def_t  defs   [reg_addr_t];
  reg_data_t value  [reg_addr_t];

  // Bits that the hardware may have changed since the model last knew them
  reg_data_t unknown[reg_addr_t];

  function new();
    define(HnId, "HN_ID", 32'h484E_0100, '0, '0, '0);
    define(HnCfg, "HN_CFG", 32'h4CB8_2810, '0, '0, '0);
    define(IrqStatus, "IRQ_STATUS", '0, '0, 32'h01FF_FFFF, 32'h01FF_FFFF);
    define(IrqEnable, "IRQ_ENABLE", 32'h00FF_FF00, 32'h01FF_FFFF, '0, '0);
    define(SnpDisable, "SNP_DISABLE", '0, '0, '0, 32'h0000_FFFF);
    for (int part = 0; part < NumPartsMax; part++)
    define(part_cfg(part), $sformatf("PART_CFG[%0d]", part), 32'h0003_FFFF, 32'h0003_FFFF, '0, '0);
    define(IoPart, "IO_PART", '0, 32'h0000_0707, '0, '0);
    define(ScrubCtrl, "SCRUB_CTRL", '0, 32'h0000_0001, '0, '0);
    define(ScrubInterval, "SCRUB_INTERVAL", 32'h0000_4000, 32'h00FF_FFFF, '0, '0);
    define(MntStartLo, "MNT_START_LO", '0, 32'hFFFF_FFC0, '0, '0);
    define(MntStartHi, "MNT_START_HI", '0, 32'h0000_FFFF, '0, '0);
    define(MntEndLo, "MNT_END_LO", '0, 32'hFFFF_FFC0, '0, '0);
    define(MntEndHi, "MNT_END_HI", '0, 32'h0000_FFFF, '0, '0);
    define(MntSetWay, "MNT_SETWAY", '0, 32'h070F_07FF, '0, '0);
    define(MntCmd, "MNT_CMD", '0, 32'h0000_000F, '0, '0);
    define(MntStatus, "MNT_STATUS", '0, '0, '0, 32'h0000_FF07);
    for (int source = 0; source < NumErrSrc; source++)
    define(ce_thresh(source), $sformatf("CE_THRESH[%0d]", source), '0, 32'h0000_FFFF, '0, '0);
    for (int slice = 0; slice < MaxSlices; slice++) begin
      define(err_reg(slice, ErrStatusOff), $sformatf("ERR_STATUS[%0d]", slice), '0, '0,
             32'h0000_0001, 32'h0000_00FF);
      define(err_reg(slice, ErrAddrLoOff), $sformatf("ERR_ADDR_LO[%0d]", slice), '0, '0, '0,
             32'hFFFF_FFFF);
      define(err_reg(slice, ErrAddrHiOff), $sformatf("ERR_ADDR_HI[%0d]", slice), '0, '0, '0,
             32'h0000_FFFF);
      define(err_reg(slice, ErrLocOff), $sformatf("ERR_LOC[%0d]", slice), '0, '0, '0,
             32'h000F_0FFF);
      define(err_reg(slice, ErrSyndOff), $sformatf("ERR_SYND[%0d]", slice), '0, '0, '0,
             32'h0000_00FF);
      for (int source = 0; source < NumErrSrc; source++) begin
        define(err_count(slice, source), $sformatf("ERR_COUNT[%0d][%0d]", slice, source), '0,
               32'hFFFF_FFFF, '0, 32'hFFFF_FFFF);
      end
    end
    reset();
  endfunction

  function void define(reg_addr_t addr, string name, reg_data_t reset, reg_data_t rw,
                       reg_data_t w1c, reg_data_t hw);
    reg_def_t def;
    def.name = name;
    def.reset = reset;
    def.rw = rw;
    def.w1c = w1c;
    def.hw = hw;
    defs[addr] = def;
  endfunction

  // ===========================================================================
  // Addresses
  // ===========================================================================

  static function reg_addr_t part_cfg(int unsigned part);
    return PartCfgBase + reg_addr_t'(4 * part);
  endfunction

  static function reg_addr_t ce_thresh(int unsigned source);
    return CeThreshBase + reg_addr_t'(4 * source);
  endfunction

  static function reg_addr_t err_reg(int unsigned slice, reg_addr_t offset);
    return ErrBase + reg_addr_t'(slice) * ErrStride + offset;
  endfunction

  static function reg_addr_t err_count(int unsigned slice, int unsigned source);
    return err_reg(slice, ErrCountOff + reg_addr_t'(4 * source));
  endfunction

  function bit mapped(reg_addr_t addr);
    return defs.exists(addr);
  endfunction

  function string name_of(reg_addr_t addr);
    if (defs.exists(addr)) return defs[addr].name;
    return $sformatf("unmapped %h", addr);
  endfunction

  function void all_addresses(ref reg_addr_t list[$]);
    list.delete();
    foreach (defs[addr]) list.push_back(addr);
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  // INIT_DONE is left unknown until the reset-time walk is reported done
  function void reset();
    foreach (defs[addr]) begin
      value[addr]   = defs[addr].reset;
      unknown[addr] = '0;
    end
    unknown[MntStatus] = MntInitDone;
  endfunction

  function void init_done();
    value[MntStatus] |= MntInitDone;
    unknown[MntStatus] &= ~MntInitDone;
  endfunction

  // ===========================================================================
  // Accesses
  // ===========================================================================

  static function reg_data_t lanes(logic [ApbDataWidth/8-1:0] strb);
    reg_data_t mask;
    for (int lane = 0; lane < ApbDataWidth / 8; lane++) mask[lane*8+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  function bit mnt_busy();
    return value[MntStatus][0] || unknown[MntStatus][0];
  endfunction

  // Expected PSLVERR of a write, applied to the model
  function bit write(reg_addr_t addr, reg_data_t data, logic [ApbDataWidth/8-1:0] strb);
    reg_def_t  def;
    reg_data_t mask;
    if (addr[1:0] != 2'b00 || !defs.exists(addr)) return 1;
    def  = defs[addr];
    mask = lanes(strb);

    if (addr == MntCmd) begin
      mnt_op_e op;
      if (!strb[0] || data[3:0] == 4'd0) return 0;
      if (data[3:0] > 4'd7 || mnt_busy()) return 1;
      op = mnt_op_e'(data[3:0]);
      value[MntCmd] = 32'(op);
      value[MntStatus] = (value[MntStatus] & ~(MntDone | MntBusy | MntSliceBusy)) | MntBusy;
      unknown[MntStatus] |= MntDone | MntBusy | MntSliceBusy;
      unknown[IrqStatus][IrqMntDone] = 1'b1;
      return 0;
    end

    if (is_err_status(addr)) begin
      if (strb[0] && data[0]) clear_record(slice_of(addr));
      return 0;
    end

    // Writing 1 snoop-disables a core, and nothing but a reset enables it
    if (addr == SnpDisable) begin
      value[addr] |= data & mask & 32'h0000_FFFF;
      return 0;
    end

    value[addr] = (value[addr] & ~(def.rw & mask)) | (data & def.rw & mask);
    value[addr] &= ~(data & def.w1c & mask);
    unknown[addr] &= ~(data & def.w1c & mask);
    if (is_err_count(addr)) unknown[addr] &= ~(def.rw & mask);
    return 0;
  endfunction

  function expect_t read(reg_addr_t addr);
    expect_t result;
    if (addr[1:0] != 2'b00 || !defs.exists(addr)) begin
      result.slverr = 1;
      result.value  = '0;
      result.care   = '1;
      return result;
    end
    result.slverr = 0;
    result.value  = value[addr];
    result.care   = ~unknown[addr];
    return result;
  endfunction

  function bit irq();
    return |(value[IrqStatus] & value[IrqEnable]);
  endfunction

  // The interrupt is known when no enabled status bit is unknown
  function bit irq_known();
    return (unknown[IrqStatus] & value[IrqEnable]) == '0;
  endfunction

  // ===========================================================================
  // Error records and counters
  // ===========================================================================

  static function bit is_err_status(reg_addr_t addr);
    return addr >= ErrBase && addr < ErrBase + MaxSlices * ErrStride && addr[7:0] == 8'h00;
  endfunction

  static function bit is_err_count(reg_addr_t addr);
    return addr >= ErrBase && addr < ErrBase + MaxSlices * ErrStride && addr[7:0] >= 8'h20 &&
        addr[7:0] < 8'h20 + 4 * NumErrSrc;
  endfunction

  static function int unsigned slice_of(reg_addr_t addr);
    return int'((addr - ErrBase) / ErrStride);
  endfunction

  function void clear_record(int unsigned slice);
    value[err_reg(slice, ErrStatusOff)]   = '0;
    value[err_reg(slice, ErrAddrLoOff)]   = '0;
    value[err_reg(slice, ErrAddrHiOff)]   = '0;
    value[err_reg(slice, ErrLocOff)]      = '0;
    value[err_reg(slice, ErrSyndOff)]     = '0;
    unknown[err_reg(slice, ErrStatusOff)] = '0;
    unknown[err_reg(slice, ErrAddrLoOff)] = '0;
    unknown[err_reg(slice, ErrAddrHiOff)] = '0;
    unknown[err_reg(slice, ErrLocOff)]    = '0;
    unknown[err_reg(slice, ErrSyndOff)]   = '0;
  endfunction

  // One logged error. Fields the error table does not list as valid are left
  // unknown, as is the syndrome when only its source defines it (tag, filter
  // and data SECDED syndromes depend on the check matrix).
  function void log_error(int unsigned slice, err_src_e src, err_sev_e sev, bit addr_valid,
                          addr_t addr, bit loc_valid, int unsigned set, int unsigned way,
                          bit synd_known, logic [7:0] synd);
    reg_addr_t status;
    reg_addr_t count;
    logic [15:0] ce;
    logic [15:0] ue;
    status = err_reg(slice, ErrStatusOff);
    count  = err_count(slice, src);

    ce = value[count][15:0];
    ue = value[count][31:16];
    if (sev == SevCorrected) begin
      if (ce != 16'(CountMax)) begin
        ce++;
        if (value[ce_thresh(src)][15:0] != 0 && ce == value[ce_thresh(src)][15:0])
          value[IrqStatus][IrqCe+slice] = 1'b1;
      end
    end else if (ue != 16'(CountMax)) begin
      ue++;
    end
    value[count] = {ue, ce};
    if (sev == SevContained) value[IrqStatus][IrqUncorr+slice] = 1'b1;
    if (sev == SevUncontained) value[IrqStatus][IrqUncont+slice] = 1'b1;
    unknown[IrqStatus] &= ~event_bits(slice);

    if (value[status][0]) begin
      value[status][1] = 1'b1;
      return;
    end
    value[status] = {24'b0, addr_valid, src, sev, 1'b0, 1'b1};
    value[err_reg(slice, ErrAddrLoOff)] = addr_valid ? addr[31:0] : '0;
    value[err_reg(slice, ErrAddrHiOff)] = addr_valid ? 32'(addr[47:32]) : '0;
    value[err_reg(slice, ErrLocOff)] = loc_valid ? {12'b0, 4'(way), 4'b0, 12'(set)} : '0;
    value[err_reg(slice, ErrSyndOff)] = synd_known ? 32'(synd) : '0;
    unknown[err_reg(slice, ErrAddrLoOff)] = addr_valid ? '0 : '1;
    unknown[err_reg(slice, ErrAddrHiOff)] = addr_valid ? '0 : '1;
    unknown[err_reg(slice, ErrLocOff)] = loc_valid ? '0 : '1;
    unknown[err_reg(slice, ErrSyndOff)] = synd_known ? '0 : 32'h0000_00FF;
  endfunction

  // Status bits that an error of the slice may set
  static function reg_data_t event_bits(int unsigned slice);
    return (32'h1 << (IrqCe + slice)) | (32'h1 << (IrqUncorr + slice)) |
        (32'h1 << (IrqUncont + slice));
  endfunction

  // An error is on its way: its status bits are unknown until it is logged
  function void expect_event(int unsigned slice);
    unknown[IrqStatus] |= event_bits(slice);
  endfunction

  // A logged field that the test accepts in a range is marked unknown here
  function void forget(reg_addr_t addr, reg_data_t bits);
    unknown[addr] |= bits;
  endfunction

  // The hardware has been read and the test takes the value as settled
  function void settle(reg_addr_t addr, reg_data_t seen, reg_data_t bits);
    value[addr]   = (value[addr] & ~bits) | (seen & bits);
    unknown[addr] &= ~bits;
  endfunction

  function void snoop_disabled(int unsigned core);
    value[SnpDisable][core] = 1'b1;
  endfunction

  function void mnt_finished();
    value[MntStatus]   = (value[MntStatus] & ~(MntBusy | MntSliceBusy)) | MntDone;
    unknown[MntStatus] &= ~(MntDone | MntBusy | MntSliceBusy);
    value[IrqStatus][IrqMntDone] = 1'b1;
    unknown[IrqStatus][IrqMntDone] = 1'b0;
  endfunction
endclass
