// =============================================================================
// crw_apb_master.svh : APB4 requester model
// =============================================================================

class crw_apb_master;
  typedef struct {
    bit                      write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth/8-1:0] strb;
    logic [2:0]              prot;
    logic                    slverr;
    longint unsigned         started;
    longint unsigned         finished;
  } xfer_t;

  crw_tb_cfg        cfg;
  crw_scoreboard    sb;
  virtual crw_tb_if vif;

  xfer_t            queue [$];
  xfer_t            done_q[$];
  apb_req_t         req;
  int unsigned      phase;
  mnt_op_e          mnt_running;

  function new(crw_tb_cfg cfg, crw_scoreboard sb, virtual crw_tb_if vif);
    this.cfg = cfg;
    this.sb  = sb;
    this.vif = vif;
    reset();
  endfunction

  function void reset();
    queue.delete();
    req   = '0;
    phase = 0;
    mnt_running = MntNone;
  endfunction

  function void read(logic [ApbAddrWidth-1:0] addr);
    xfer_t xfer;
    xfer = '{default: '0};
    xfer.addr = addr;
    queue.push_back(xfer);
  endfunction

  function void write(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    write_strb(addr, data, '1);
  endfunction

  function void write_strb(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data,
                           logic [ApbDataWidth/8-1:0] strb);
    xfer_t xfer;
    xfer = '{default: '0};
    xfer.write = 1;
    xfer.addr = addr;
    xfer.data = data;
    xfer.strb = strb;
    queue.push_back(xfer);
  endfunction

  // PPROT is ignored by the completer, so any value may be driven
  function void protect(logic [2:0] prot);
    if (queue.size() > 0) queue[$].prot = prot;
  endfunction

  function bit idle();
    return queue.size() == 0 && phase == 0;
  endfunction

  // Error records and maintenance commands as software sees them
  function void cover_xfer(xfer_t xfer);
    if (!xfer.write && xfer.addr[15:12] == 4'h1 && xfer.addr[11:8] < 4'(MaxSlices) &&
        xfer.addr[7:0] == 8'h00 && !xfer.slverr)
      sb.cov.error_record(xfer.data);
    if (xfer.write && xfer.addr == 16'h0214 && xfer.strb[0] && xfer.data[3:0] inside {[1 : 7]}) begin
      sb.cov.maintenance(mnt_op_e'(xfer.data[3:0]),
                         xfer.slverr ? crw_coverage::MntRefused : crw_coverage::MntStarted);
      if (!xfer.slverr) mnt_running = mnt_op_e'(xfer.data[3:0]);
    end
    if (!xfer.write && xfer.addr == 16'h0218 && xfer.data[1] && mnt_running != MntNone) begin
      sb.cov.maintenance(mnt_running, crw_coverage::MntDone);
      mnt_running = MntNone;
    end
  endfunction

  // Setup phase, then access phase until PREADY
  function void drive(bit in_reset);
    if (in_reset) begin
      reset();
      vif.apb_req = req;
      return;
    end
    case (phase)
      0: begin
        req = '0;
        if (queue.size() > 0) begin
          req.psel = 1'b1;
          req.pwrite = queue[0].write;
          req.paddr = queue[0].addr;
          req.pwdata = queue[0].write ? queue[0].data : '0;
          req.pstrb = queue[0].write ? queue[0].strb : '0;
          req.pprot = queue[0].prot;
          queue[0].started = sb.cycle;
          phase = 1;
        end
      end
      1: begin
        req.penable = 1'b1;
        phase = 2;
      end
      default: ;
    endcase
    vif.apb_req = req;
  endfunction

  function void sample (bit in_reset);
    apb_rsp_t rsp;
    rsp = vif.apb_rsp;
    if (in_reset) return;
    if (phase == 2 && rsp.pready) begin
      xfer_t xfer;
      xfer = queue.pop_front();
      if (!xfer.write) xfer.data = rsp.prdata;
      xfer.slverr   = rsp.pslverr;
      xfer.finished = sb.cycle;
      cover_xfer(xfer);
      done_q.push_back(xfer);
      phase = 0;
      req   = '0;
    end
  endfunction
endclass
