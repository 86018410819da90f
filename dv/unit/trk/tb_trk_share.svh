// =============================================================================
// tb_trk_share.svh : Directed case for the per-core share of a pool
// =============================================================================

// The pipe takes no pass, so every entry taken stays busy. Cores 1 and 2 have
// no DAT room. Core 1 sends reads of new lines and must be rejected once it
// holds its share of the general pool, while the rest of the pool is free, and
// share_held must show it. The
// reservation for its rejection is given back and must be made again once a
// grant is pending. Core 1's Grant takes it past its share, and a granted read
// without a reservation is held to the rule. Core 2 is then accepted up to its
// share of what is left, and the writeback pool keeps a count of its own.
// Core 3, with room, then takes entries past its share.
bit share_on = 1'b0;
int share_reserves  [NumRetryPools];

always @(posedge clk) begin
  if (share_on && rst_n) begin
    for (int p = 0; p < NumRetryPools; p++) share_reserves[p] += int'(reserve[p]);
  end
end

// Entries a core can take while others hold the given count and the rest is free
function automatic int share_limit_of(int size, int others);
  return (ShareScale * (size - others) + ShareScale) / (ShareScale + 1);
endfunction

function automatic int share_rsvd();
  return $countones(u_dut.u_queue.u_alloc.rsvd_q);
endfunction

// Sends one request and returns whether it was rejected in its arrival cycle
task automatic share_send(req_flit_t flit, output bit rejected);
  @(negedge clk);
  stage_req_valid = 1'b1;
  stage_req       = flit;
  @(negedge clk);
  rejected        = rej_valid && (rej.src == flit.src) && (rej.txn == flit.txn);
  stage_req_valid = 1'b0;
  stage_req       = '0;
endtask

task automatic share_pulse_grant(int pool, int cycles);
  @(negedge clk);
  stage_grant_pend[pool] = 1'b1;
  repeat (cycles) @(negedge clk);
  stage_grant_pend[pool] = 1'b0;
  repeat (3) @(negedge clk);
endtask

// Sends requests of new lines until one is rejected, checking share_held of
// the pool after each accept, and returns the count accepted and the flit rejected
task automatic share_fill(req_op_e op, int src, int pool, int txn_base, int expected,
                          output int accepted, output req_flit_t rejected_flit);
  bit rejected;
  req_flit_t flit;
  line_addr_t line;
  accepted = 0;
  rejected = 1'b0;
  while (!rejected && accepted <= PoolSize[pool]) begin
    line = directed_line(accepted % 8);
    script_line[line] = '0;
    flit = room_flit(op, node_id_t'(src), txn_id_t'(txn_base + accepted), line);
    share_send(flit, rejected);
    if (rejected) begin
      rejected_flit = flit;
    end else begin
      accepted++;
      repeat (2) @(negedge clk);
      if (share_held[pool][src] != (accepted >= expected))
        fail($sformatf(
             "core %0d holds %0d of pool %0d with share_held %b",
             src,
             accepted,
             pool,
             share_held[pool][src]
             ));
    end
  end
  if (accepted != expected)
    fail($sformatf(
         "core %0d took %0d entries of pool %0d before a rejection, its share is %0d",
         src,
         accepted,
         pool,
         expected
         ));
endtask

task automatic share_limit();
  localparam int First = 1;
  localparam int Second = 2;
  localparam int Roomy = 3;
  int         first_gen;
  int         second_gen;
  int         first_wb;
  int         taken;
  bit         rejected;
  req_flit_t  retried_flit;
  req_flit_t  extra_flit;
  req_flit_t  flit;
  line_addr_t line;

  first_gen  = share_limit_of(Cfg.TrkGen, 0);
  second_gen = share_limit_of(Cfg.TrkGen, first_gen + 1);
  first_wb   = share_limit_of(Cfg.TrkWb, 0);

  directed_start();
  pipe_on  = 1'b0;
  share_on = 1'b1;
  stage_dat_room[First]  = 1'b0;
  stage_dat_room[Second] = 1'b0;
  repeat (4) @(negedge clk);

  // core 1 up to its share of the general pool
  share_fill(ReqReadShared, First, PoolGen, 0, first_gen, taken, retried_flit);
  if (share_held[PoolGen][Second] || share_held[PoolWb][First])
    fail("share_held set for a core or pool within its share");

  // the reservation for its rejection, given back and made again
  share_reserves = '{0, 0};
  share_pulse_grant(PoolGen, 1);
  if (share_reserves[PoolGen] != 1 || share_rsvd() != 1)
    fail($sformatf(
         "one pending cycle made %0d reservations, %0d held, expected 1",
         share_reserves[PoolGen],
         share_rsvd()
         ));
  @(negedge clk);
  stage_unreserve[PoolGen] = unreserve_t'(1);
  @(negedge clk);
  stage_unreserve[PoolGen] = '0;
  repeat (3) @(negedge clk);
  if (share_rsvd() != 0) fail("the reservation given back is still held");
  share_reserves = '{0, 0};
  share_pulse_grant(PoolGen, 4);
  if (share_reserves[PoolGen] != 1 || share_rsvd() != 1)
    fail($sformatf(
         "the rejection whose reservation was given back got %0d reservations, %0d held, expected 1",
         share_reserves[PoolGen],
         share_rsvd()
         ));

  // the Grant's resend takes the reservation past the share, and a granted
  // read that finds none is held to the rule
  retried_flit.granted = 1'b1;
  share_send(retried_flit, rejected);
  if (rejected) fail("core 1's granted resend was rejected with its reservation held");
  @(negedge clk);
  if (share_rsvd() != 0) fail("core 1's granted resend left its reservation");
  line = directed_line(3);
  script_line[line] = '0;
  extra_flit = room_flit(ReqReadShared, node_id_t'(First), txn_id_t'(200), line);
  extra_flit.granted = 1'b1;
  share_send(extra_flit, rejected);
  if (!rejected) fail("core 1's granted read without a reservation went past its share");

  // core 2 while core 1 holds more than its share
  share_fill(ReqReadShared, Second, PoolGen, 0, second_gen, taken, flit);
  if (!share_held[PoolGen][First]) fail("share_held of core 1 cleared while it holds its share");

  // the writeback pool
  share_fill(ReqEvictClean, First, PoolWb, 100, first_wb, taken, flit);
  if (share_held[PoolWb][Second]) fail("share_held of core 2 set in the writeback pool");

  // a core with room takes the general entries left, past its share
  taken = 0;
  rejected = 1'b0;
  while (!rejected && taken < Cfg.TrkGen) begin
    line = directed_line(taken % 8);
    script_line[line] = '0;
    flit = room_flit(ReqReadShared, node_id_t'(Roomy), txn_id_t'(300 + taken), line);
    share_send(flit, rejected);
    if (!rejected) taken++;
  end
  if (taken != Cfg.TrkGen - first_gen - 1 - second_gen)
    fail($sformatf("core %0d with room took %0d general entries of %0d left", Roomy, taken,
                   Cfg.TrkGen - first_gen - 1 - second_gen));
  if (share_held[PoolGen][Roomy]) fail("share_held set for a core with room");
  stage_dat_room[First]  = 1'b1;
  stage_dat_room[Second] = 1'b1;

  // drain
  share_on = 1'b0;
  pipe_on  = 1'b1;
  for (int cycle = 0; cycle < 2000 && live_count != 0; cycle++) @(negedge clk);
  repeat (4) @(negedge clk);
  if (share_held != '0) fail("share_held set with every pool free");
  directed_end();
endtask
