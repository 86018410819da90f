#######################
Crewel-HN Design Review
#######################

The plan was reviewed once before any design work, against the requirements
alone, in three independent reviews. Each hunted one kind of failure:
ordinary operation, limits with errors and mode changes, and budgets. Every finding was shown with a failing case and led to a change in
the plan, which the interface specification and the microarchitecture
document now carry. The reviews also checked the 16-grant retry bound, the
reset-time walk, the latency of a snooped dirty forward and the cost of
recovery in the error-injection run, and found no fault in them.

==========
1 Findings
==========

The findings are given in the following table. A top-level test runs under
``make test``, a model under ``make model``, a proof under ``make formal``,
and the layout under ``make pnr``. A test or run marked "planned" does not
exist yet, so the finding is not yet covered. The table is updated as the
tests land.

+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| ID     | Failing case                             | Severity | Fix                            | Covering test or run           |
+========+==========================================+==========+================================+================================+
| HN-R1  | Core A holds X in M. B's ReadUnique of X | high     | A victim tracker goes directly | Top-level test                 |
|        | is queued and has not made its pass. A   |          | behind the line's tracker that | sf_evict_unpassed (planned),   |
|        | pass for another line evicts X's filter  |          | has made its pass, or at the   | pipeline model of make model   |
|        | entry, and the victim tracker queues     |          | head of the queue.             | (planned), filter superset     |
|        | behind B. B's pass finds no entry and    |          |                                | proof of make formal (planned) |
|        | grants E from memory, so A and B both    |          |                                |                                |
|        | hold X. With four such victims, each     |          |                                |                                |
|        | behind a tracker that needs a victim,    |          |                                |                                |
|        | every replay aborts.                     |          |                                |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R2  | A flush walks the LLC first. The filter  | high     | The flush walks the filter     | Top-level test flush_traffic,  |
|        | walk then back-invalidates a dirty core  |          | first. Dirty data that         | checking memory against the    |
|        | line and the victim places it in the     |          | maintenance collects goes to   | reference model after          |
|        | LLC, so the flush ends with memory       |          | memory and invalidates the LLC | completion (planned)           |
|        | stale.                                   |          | copy.                          |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R3  | A scrub or a hit reads way w with a      | high     | A pass that reads a data way   | Top-level tests                |
|        | single-bit error and queues its          |          | locks it from P4 until its     | err_inject_scrub_fast and      |
|        | correction for slot B. A later WriteBack |          | correction is written.         | dat_corr_vs_writeback          |
|        | or fill writes w first, and the late     |          | Corrections take slot B first, | (planned)                      |
|        | correction overwrites it with old data.  |          | and a pass that would touch a  |                                |
|        |                                          |          | locked way aborts.             |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R4  | Line A's filter entry has a parity error | high     | On a parity error the request  | Top-level tests                |
|        | and core 3 holds A in M. A ReadShared    |          | uses only snoops that leave no | sf_parity_live_tracker and     |
|        | broadcast without a copy leaves core 3   |          | dirty owner but the requester, | upgrade_retry_snoop_parity     |
|        | in O while the pass writes no owner, so  |          | and CleanUnique is served as   | (planned)                      |
|        | the next reader gets stale data. A       |          | ReadUnique.                    |                                |
|        | retried CleanUnique on the all-present   |          |                                |                                |
|        | entry is served as an upgrade and gets   |          |                                |                                |
|        | no data.                                 |          |                                |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R5  | A pass that finds a parity error or a    | high     | Every pass applies its error   | Top-level test                 |
|        | tag double-bit error aborts for lack of  |          | actions whether or not it      | sf_parity_no_victim with every |
|        | a victim tracker. Its row write-back     |          | aborts. A parity entry is      | victim tracker busy, checking  |
|        | either recomputes parity over the bad    |          | rewritten in safe form and a   | one log entry and no under-    |
|        | vector, so the filter under-reports, or  |          | tag with an uncorrectable      | report (planned)               |
|        | logs the error again on every replay. A  |          | error is written invalid.      |                                |
|        | re-encoded double-bit tag can alias      |          |                                |                                |
|        | another line.                            |          |                                |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R6  | A holds X in M with a WriteBack waiting  | high     | A core cancels its WriteData   | Top-level test wb_cross_snoop, |
|        | for DBID. A SnpShared without a copy     |          | only when its snoop answer     | with SnpShared without a copy  |
|        | leaves A in O, A then sends cancelled    |          | gave the dirty data away.      | and SnpOnce crossings          |
|        | WriteData, and the only dirty copy is    |          |                                | (planned), protocol model of   |
|        | lost.                                    |          |                                | make model (planned)           |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R7  | Invalidated cores stayed in the filter.  | high     | The pass writes the state at   | Top-level test                 |
|        | A retried CleanUnique from an            |          | the tracker's completion and   | upgrade_retry_snoop (planned), |
|        | invalidated core then found itself       |          | removes every core sent an     | protocol model of make model   |
|        | present and was granted M without data.  |          | invalidating snoop.            | (planned)                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R8  | One FIFO per slice at the crossbar's DAT | high     | The slice DAT input selects by | Top-level test throughput_hits |
|        | input blocks on its head message. Eight  |          | destination from a shared      | (planned)                      |
|        | slices over 16 ports saturate near 0.76  |          | buffer, with one match per     |                                |
|        | beats per slice, or 3.06 lines per cycle |          | cycle.                         |                                |
|        | against 3.6.                             |          |                                |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R9  | A one-port array busy for both cycles of | medium   | The macros take one operation  | Top-level test throughput_hits |
|        | its two-cycle read serves one read and   |          | per cycle, and the second      | (planned), slice layout of     |
|        | one write per four cycles, 0.25 passes   |          | cycle of latency is an output  | make pnr (planned)             |
|        | per cycle.                               |          | register.                      |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R10 | The 2-bit RRPV had no protection, so     | high     | One parity bit covers the RRPV | Top-level test                 |
|        | about 2 in 46 tag flips would be missed  |          | and the hint.                  | err_inject_random, checking    |
|        | by the log in the error-injection run.   |          |                                | every injected flip against    |
|        |                                          |          |                                | the error counters (planned)   |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R11 | A streaming miss holds its tracker about | high     | CompAck-wait entries free the  | Top-level test mem_stream,     |
|        | 64 cycles with its CompAck, so one       |          | tracker after the last beat,   | measuring the miss rate per    |
|        | request every two cycles needs 32        |          | maintenance uses the victim    | slice (planned)                |
|        | trackers, and the general pool had 31.   |          | pool, and the general pool is  |                                |
|        |                                          |          | 32.                            |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+
| HN-R12 | The hit latency summed to 16 or 17       | medium   | New requests enter P0 on       | Top-level test hit_latency     |
|        | cycles, not 14, leaving one cycle of     |          | arrival with the CAM compare   | (planned)                      |
|        | margin.                                  |          | overlapped, and hit data       |                                |
|        |                                          |          | bypasses an empty egress FIFO. |                                |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------+

