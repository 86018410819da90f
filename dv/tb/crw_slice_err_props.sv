// =============================================================================
// crw_slice_err_props.sv : Age of tag, filter and data errors in a slice
// =============================================================================

module crw_slice_err_props
  import crw_pkg::*;
#(
    // Cycles from the pass or read that finds an error to its event or
    // count at the slice edge. The three register stages of the error record
    // and the detection cycle make up the rest of the 32 cycles.
    parameter  int unsigned AgeLimit = 28,
    localparam int unsigned Sources  = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic      [SliceIdWidth-1:0] slice_id_i,
    input logic      [ NumErrLanes-1:0] err_valid_i,
    input err_lost_t                    err_lost_i [NumErrSrc]
);

  function automatic string kind_of(int src);
    return (src == ErrSrcTag) ? "tag" : ((src == ErrSrcSf) ? "sf" : "dat");
  endfunction

  // ===========================================================================
  // Errors found and errors out, per source
  // ===========================================================================

  // A tag or filter pass pushes its record in P3, one cycle after its check.
  // The array's events and the line buffers' reports go to the data lane.
  int unsigned found[Sources];
  int unsigned out  [Sources];

  always_comb begin
    found[ErrSrcTag] = u_tag.u_set.p3_valid_q ? $countones(u_tag.u_set.p3_kind_q) : 0;
    found[ErrSrcSf]  = u_sf.u_set.p3_valid_q ? $countones(u_sf.u_set.p3_kind_q) : 0;
    found[ErrSrcDat] = int'(u_dat.u_arr.err_valid_o) + $countones(u_dat.u_buf.u_err.buf_valid_i);
    for (int src = 0; src < Sources; src++) begin
      out[src] = int'(err_valid_i[src]) + int'(err_lost_i[src].ce) + int'(err_lost_i[src].ue);
    end
  end

  // ===========================================================================
  // Ages
  // ===========================================================================

  // Errors leave in the order found, except that counts past a full queue
  // pass queued events, so the oldest error not yet out is the one checked.
  // The array's event leaves in the cycle it is found, so the errors found
  // are taken in before those out.
  longint unsigned now;
  longint unsigned found_at  [Sources] [$];
  longint unsigned age_max   [Sources];
  longint unsigned total     [Sources];
  longint unsigned lost_total[Sources];
  int unsigned     failures;

  initial begin
    now      = 0;
    failures = 0;
    for (int src = 0; src < Sources; src++) begin
      age_max[src]    = 0;
      total[src]      = 0;
      lost_total[src] = 0;
    end
  end

  always @(posedge clk) begin
    now++;
    for (int src = 0; src < Sources; src++) begin
      if (!rst_n) begin
        found_at[src].delete();
        continue;
      end
      if (err_lost_i[src].ce != '0 || err_lost_i[src].ue != '0) begin
        lost_total[src] += err_lost_i[src].ce + err_lost_i[src].ue;
        crw_ram_fault_pkg::count_lost(kind_of(src), int'(slice_id_i),
                                      int'(err_lost_i[src].ce) + int'(err_lost_i[src].ue));
      end
      total[src] += found[src];
      repeat (found[src]) found_at[src].push_back(now);
      repeat (out[src]) begin
        if (found_at[src].size() == 0) begin
          if (failures++ < 4) begin
            $error("slice %0d: %s error out with none found", slice_id_i, kind_of(src));
          end
          break;
        end
        void'(found_at[src].pop_front());
      end
      if (found_at[src].size() != 0) begin
        longint unsigned age;
        age = now - found_at[src][0];
        if (age > age_max[src]) age_max[src] = age;
        if (age > AgeLimit) begin
          if (failures++ < 4) begin
            $error("slice %0d: %s error found %0d cycles ago is not out (limit %0d)", slice_id_i,
                   kind_of(src), age, AgeLimit);
          end
          found_at[src].delete();
        end
      end
    end
  end

  final begin
    for (int src = 0; src < Sources; src++) begin
      if (total[src] != 0) begin
        $display(
            "crw_slice_err_props: slice %0d %s %0d errors, %0d past the queue, oldest %0d cycles (limit %0d)",
            slice_id_i, kind_of(src), total[src], lost_total[src], age_max[src], AgeLimit);
      end
    end
  end

endmodule

bind crw_slice crw_slice_err_props u_err_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .slice_id_i (slice_id_i),
    .err_valid_i(err_valid_o),
    .err_lost_i (err_lost_o)
);
