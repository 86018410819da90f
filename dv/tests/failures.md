# Top-level test failures

Each case below was seen with the top-level testbench (dv/tb/tb.f, built as in
dv/run_tests.py) against the committed RTL (commit cdc2097) unless it says
otherwise.
A case gives the test and seed, the stimulus at the ports, what the Crewel-HN
Interface Specification expects, and what was seen. Tests of units that are
not built yet are left out, because known_issues.txt already lists them.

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

Seen: 0.470 lines per cycle (2.13 cycles per request), with 23.1 reads in
flight on average and at most 25, and no Retry. Offering more requests makes
it worse: with 5 cores of 8 (40 outstanding) the slice sends 1,462 Retries
for 1,494 completions and delivers 0.436 lines per cycle with 21.3 reads in
flight on average. With 32 requests outstanding, 0.470 lines per cycle
means about 68 cycles from request to completion at the requester, where the
budget of Crewel-HN Microarchitecture, section 8.2, allows a tracker
about 58 cycles per streaming miss.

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

Seen: 3.615 lines per cycle with 8-beat buffers, 3.624 with 16, and 3.501 with
the 4-beat minimum, so the target holds only when every core buffers more
than the minimum.

## 3 Single-bit flips reach the cores uncorrected

Test `random_sram_flips` seed 105 (`+ram_flip_every=2000 +ram_flip_seed=105`),
and `error_injection_target` seed 313.

Stimulus: random private traffic on every core (ReadShared, ReadUnique with
stores, WriteBack, EvictClean and silent drops), with every RAM model flipping
one bit per 2,000 reads.

Expected: no data mismatch, because every single-bit error in the stored data
is corrected (section 8.1).

Seen: from cycle 4,213 on, CompData carries data that matches no written
version of its line while its first 64-bit word is right, so a bit elsewhere
in the beat is wrong. The same wrong value comes back on later reads (line
0x000198a3021 at cycles 4,213, 4,797 and 5,353), so it is stored. By cycle
14,274 the models had flipped 9 bits in the data banks, 6 in the ingress
buffer (`u_dat.u_ibuf`) and 10 in the tags. Crewel-HN Microarchitecture, section 5.6,
stores every line-buffer beat as SECDED(72,64) words, so a flip in the
ingress buffer must be corrected too; an uncorrected one would be written
into the LLC under fresh ECC and give exactly this. The same test passed
against an uncommitted working tree built at about 04:12. Because the
Microarchitecture also says buffer errors are not reported as error events,
`error_injection_target` expects only the flips in the data, tag and filter
arrays in the error counters.

## 4 Read queue underflow in the working tree of 04:36

Tests `read_shared_miss_hit` seed 11 and every other test that sends a
request, built from the uncommitted working tree of about 04:36 (not the
commit above).

Stimulus: after the reset-time walk core 0 sends 16 ReadShared misses, two to
each slice.

Expected: CompData for each, as in the committed RTL.

Seen: `g_slice[0].u_slice.u_pipe.u_rdq.a_no_underflow` (crw_fifo) fails in
cycle 2,068, eight cycles after the first request. This may be an edit in
progress.
