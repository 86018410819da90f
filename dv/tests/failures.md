# Top-level test failures

Cases 1 and 2 were seen with the top-level testbench (dv/tb/tb.f, built as in
dv/run_tests.py) against the committed RTL of commit cdc5023, and case 1 again
against commit 437c294. Case 3 was found by reasoning while a test was written
and has not been run against a design.
A case gives the test and seed, the stimulus at the ports, what the Crewel-HN
Interface Specification expects, and what was seen. Tests of units that are
not built yet are left out, because known_issues.txt already lists them.

Case 1 no longer fails: perf_miss_stream measures 0.500 requests per cycle,
because a fill is now offered in the cycle after its last R beat and a line
whose two beats arrive back to back goes to the egress with the fill offer.
The margin of case 2 is closed. The listed test `perf_hit_throughput_min_dat`
runs `perf_hit_throughput` with the 4-beat minimum and measured 3.711 lines
per cycle against the build of commit cd216cd.
Case 3 is settled by design review finding HN-R18, under which a ReadShared
on a safe-form entry invalidates every other core and records the requester
alone; model_parity_safe_form_then_upgrade passes.

## 1 Miss streaming below one request every two cycles

Test `perf_miss_stream` seed 203 (`+dat_depth=8`).

Stimulus: cores 0 to 3 each keep 8 ReadShared requests outstanding to lines
of slice 2 that were never read, so every request misses and 32 requests are
always outstanding, the size of the general pool. A core sends a new request
as soon as one completes, sends CompAck at once and drops the line silently.
Memory answers every read after 48 cycles with no backpressure and no errors.
The rate is measured over 3,000 cycles after a 400-cycle warm-up.

Expected: one request every two cycles, 0.5 lines per cycle delivered from
slice 2, with 24 or more reads in flight at its memory port (requirements,
Clock and sizing, and section 1.3).

Seen: 0.485 lines per cycle (2.06 cycles per request), with 23.7 reads in
flight on average and at most 25, and no Retry. Offering more requests makes
it worse: with 5 cores of 8 (40 outstanding) the slice sends 1,532 Retries
for 1,564 memory reads and delivers 0.457 lines per cycle, and with 8 cores of
8 it delivers 0.447. With 32 requests outstanding, 0.485 lines per cycle
means about 66 cycles from request to completion at the requester, where the
budget of Crewel-HN Microarchitecture, section 8.2, allows a tracker about 58
cycles per streaming miss.

## 2 Hit throughput depends on the cores' DAT buffering

Test `perf_hit_throughput` seed 202. The listed run gives each core model 8
beats of DAT buffering (`+dat_depth=8`) and passes. This case records a
margin found by rerunning it with other depths, not a failed listed test.

Stimulus: 16 cores each keep 8 ReadShared hits outstanding to their own 64
lines, which were filled into the LLC by a first read and released by
EvictClean. A core returns each DAT credit in the cycle after the beat
arrives.

Expected: at least 3.6 lines per cycle (section 1.3). Section 4.2 lets a core
offer as few as 4 DAT credits.

Seen: 3.634 lines per cycle with 8-beat buffers, 3.633 with 16, and 3.495
with the 4-beat minimum, so the target holds only when every core buffers
more than the minimum.

## 3 A ReadShared on a parity-error entry re-adds an invalidated core

Test `model_parity_safe_form_then_upgrade` seed 414. Not yet run against a
design, because the snoop filter is not built.

Stimulus: cores 0 and 1 share X. Core 1's CleanUnique passes and invalidates
core 0 (CU2), while core 0's own CleanUnique is retried and its resend held.
X's filter entry then gets a parity error, and core 2's ReadShared of X passes
first. Core 0 then resends its CleanUnique.

Expected: core 0 receives CompData, because a CleanUnique retried and then
invalidated is served as ReadUnique (Crewel-HN Interface Specification,
section 10, row "Snoop and pending upgrade", and section 4.12, rule 8).

Conflict: the RS5 row of section 4.8 writes every core present after the
broadcast SnpShared, which adds core 0 back. Core 0's CleanUnique then finds
itself present with another holder (CU2) and is answered with Comp, so it
holds nothing. A design that follows RS5 as written fails the test, so the
RS5 row and the rule of section 10 disagree for this sequence. The protocol
model's case of the same name expects invalidating snoops and an entry of
exactly {core 2} after the pass.
