# Addendum to dest_credit.md after the design review (read this; it overrides the note where they differ)

The full review is /work/wt/notes/review_dest_credit.md (faults F1..F11 with worked cases). Fixes decided:

trkmem (crw_trk, crw_trk_issue, crw_mem):
- F1: apply the room mask to crw_trk_cand's wait_i as well as req_i (queued & room), or the starved-candidate
  hold locks out every stored entry (shown in a small bench: /tmp/review/cand/tb.sv).
- F2: the commit point of a DBID/Comp response is its LOAD into crw_trk_issue's response register (rsp_load),
  because dbid_o/comp_o/mbuf_alloc_o act at load. Pick only candidates whose requester has RSP room; never
  withdraw. Output the load event and its destination so the egress counts it: new crw_trk outputs
  `rsp_commit_o` (logic, = rsp_load) and `rsp_commit_tgt_o` (node_id_t). The egress then drops the destination
  term from trk_ready_o (trk_ready_o stays as today: queue room only).
- F6: decode the next pass with pass_kind_of from the entry's phase (not only op), and give entries whose
  requester is gone (gone_i) room, so a disabled core's placement/ending passes are never held.
- F7: the pipe (crw_pipe_dwq) takes a fill with no room term and pipe must not change: the glue masks the fill
  offer toward the pipe with the registered room of the fill's tracker (slice helper does that in crw_slice
  using fill_room_o[fill_trk]); crw_mem must still withdraw an offer whose room is low and must treat a
  masked offer as not taken.
- F11: a link or spec source that fails only on destination room counts as absent for the source priority,
  so it does not hold back the source below it.

slice (crw_slice_egress, crw_slice):
- F2: count an RSP commitment for the tracker at crw_trk's rsp_commit_o / rsp_commit_tgt_o (load), not at queue
  acceptance; trk_ready_o has no destination term. Two RSP commitments per cycle remain possible (pipe P0
  reservation and a tracker load), so rsp_room "two more fit" stays.
- F3: a push claimed by the merge buffer (crw_slice: egr_push = pipe_egr_push && !mbuf_egr_claim) never reaches
  the link: add beats only for egr_push into crw_dat; the pipe push (claimed or not) ends its reservation.
- F7: mask mem's fill_valid toward the pipe with fill_room_o[fill_trk] (registered room of that tracker).
- F8: egr_valid_i |-> egr_ready_o is vacuous (crw_dat_egr drives valid = have_line && ready). Make the egress's
  DAT ready constant 1 (the accounting guarantees room) and assert instead that every beat sent to the link finds
  its port under its link allotment (in-link count of p < cap and the shared part not over), and the same for RSP.
- F9 (performance, perf_miss_stream target 0.5): do not hold a pass reservation to t+9. Release it early when the
  pass will not deliver: the pass outcome registered out of P4 (the pipe's result to the tracker, field exp_dlv /
  status) is visible in crw_slice at a fixed cycle after P0; release then when no delivery is expected, else at
  its P8 push (even cycle). A fill reservation ends at its push (pipe push in an odd cycle ends the oldest fill
  reservation; fills push at take T or exactly T+2). Assert the matching.

retry (crw_xbar_retry):
- F4: the rejection queue must not be one FIFO for all cores: offer the oldest entry whose core allows (age matrix
  like crw_xbar_snp_in), keeping each core's order, or a stalled core's head Retry fills the queue and stops the
  slice's REQ input (req_room_o).
- F5: if an offer is withdrawn, a withdrawn Grant must restore sent_q/total_q (not go through cancel/unreserve),
  and count sent_q when a Retry has left, so no Grant reaches a core before its Retry (a_grant_after_retry).
  The 16-Grant bound is kept for every core whose RSP output has credit; state that in doc/architecture.rst 4.3
  (the lead amends the interface spec 4.15 wording).

Known and left (the lead lists them): F10 (victim trackers can wait on a stalled core's passed read), requests on
a line queued behind a stalled core's WriteBack/EvictClean wait for it, a CleanUnique decide pass is counted as a
read for DAT room.
