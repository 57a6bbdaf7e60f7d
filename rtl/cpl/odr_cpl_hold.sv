// Completion timeout hold

module odr_cpl_hold
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic                                  contained,
    input  tag_state_e                            state        [TAGS],
    input  logic       [TAG_GEN_W-1:0]            gen          [TAGS],
    // New request
    input  logic                                  alloc,
    input  logic       [    TAG_W-1:0]            alloc_idx,
    // Completions taken by the receive screen with their tag waiting
    input  logic       [          1:0]            mark,
    input  logic       [          1:0][TAG_W-1:0] mark_slot,
    // Completion judged by the checks, found waiting by the screen
    input  logic                                  judge_valid,
    input  logic       [    TAG_W-1:0]            judge_slot,
    input  logic       [TAG_GEN_W-1:0]            judge_gen,
    // Scanned tag past its timeout
    input  logic                                  timeout_valid,
    input  logic       [    TAG_W-1:0]            timeout_idx,
    input  logic                                  sent_hit,
    input  logic       [    TAG_W-1:0]            sent_idx,
    input  logic                                  apply_valid,
    input  logic       [    TAG_W-1:0]            apply_slot,
    input  logic                                  apply_end,
    // Timeout decision
    output logic                                  timeout_fire,
    output logic       [    TAG_W-1:0]            timeout_slot,
    output logic       [     TAGS-1:0]            closed,
    // Completions taken for each tag and not yet judged, and the tag whose last one was judged
    output logic       [     TAGS-1:0]            unjudged,
    output logic                                  settled,
    output logic       [    TAG_W-1:0]            settled_slot
);

  // The receive register, the completion queue and the checks hold fewer than 16 completions
  // between them, so four bits count every completion of a tag in flight.
  localparam int PEND_W = 4;

  logic [       1:0]            mark_q;
  logic [       1:0][TAG_W-1:0] mark_slot_q;
  logic [PEND_W-1:0]            pend_q       [TAGS];
  logic [PEND_W-1:0]            taken_q      [TAGS];
  logic [  TAGS-1:0]            taken_mark;
  logic                         settle;
  logic [  TAGS-1:0]            expired_q;
  logic                         due_q;
  logic [ TAG_W-1:0]            due_slot_q;
  logic                         due_marked;
  logic                         due_pending;
  logic                         due_live;
  logic                         timeout_hold;

  // Register the marks of the screen, so that the receive input ends in a flop here
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mark_q <= '0;
    end else begin
      mark_q <= mark;
    end
  end

  always_ff @(posedge clk) begin
    mark_slot_q <= mark_slot;
  end

  // Register the scanned tag, and decide its timeout in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      due_q <= 1'b0;
    end else begin
      due_q <= timeout_valid;
    end
  end

  always_ff @(posedge clk) begin
    due_slot_q <= timeout_idx;
  end

  // Hold the timeout while a completion received by the timeout cycle is not yet judged
  // A mark registered in this cycle belongs to the timeout cycle, so it holds the timeout too.
  assign due_marked = !expired_q[due_slot_q] &&
      ((mark_q[0] && (mark_slot_q[0] == due_slot_q)) ||
       (mark_q[1] && (mark_slot_q[1] == due_slot_q)));
  assign due_pending = (pend_q[due_slot_q] != '0) || due_marked;
  assign due_live = due_q && (state[due_slot_q] == TAG_WAIT) && !contained &&
      !(apply_valid && apply_end && (apply_slot == due_slot_q)) &&
      !(sent_hit && (sent_idx == due_slot_q));

  // Hold a timeout for one scan at most
  // A completion whose later beats never arrive is never judged, so a second examination takes
  // the timeout whatever is still unjudged, and those completions then find the tag ended.
  assign timeout_hold = due_live && due_pending && !expired_q[due_slot_q];
  assign timeout_fire = due_live && !timeout_hold;
  assign timeout_slot = due_slot_q;

  // Count the completions of each tag between the screen and the checks
  // An expired tag counts no further completions, so the count then drains to the ones that
  // arrived by its timeout cycle, and a later one finds the count at zero and leaves it there. The
  // count also runs in containment, because completions received before the trigger are still
  // judged against it, and containment advances the generation of the tags that it fails. Outside
  // containment only a completion of the tag's own generation is taken off, and a new request
  // starts from zero, so a completion left over from an earlier generation never lowers the count.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int t = 0; t < TAGS; t++) begin
        pend_q[t] <= '0;
      end
      expired_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        logic [1:0] arrive;
        logic       leave;
        for (int pos = 0; pos < 2; pos++) begin
          arrive[pos] = mark_q[pos] && (mark_slot_q[pos] == TAG_W'(t)) && !expired_q[t];
        end
        leave = judge_valid && (judge_slot == TAG_W'(t)) && (pend_q[t] != '0) &&
            (contained || (judge_gen == gen[t]));
        if (alloc && !contained && (alloc_idx == TAG_W'(t))) begin
          pend_q[t] <= '0;
        end else begin
          pend_q[t] <= pend_q[t] + PEND_W'(arrive[0]) + PEND_W'(arrive[1]) - PEND_W'(leave);
        end
        if (timeout_hold && (due_slot_q == TAG_W'(t))) begin
          expired_q[t] <= 1'b1;
        end else if (alloc && !contained && (alloc_idx == TAG_W'(t))) begin
          expired_q[t] <= 1'b0;
        end
      end
    end
  end

  // Count every completion that the screen took for each tag while it waited, until the checks
  // judge it
  // Unlike the count above, this one also counts a completion received after the timeout cycle,
  // and it is not cleared when the tag is given out, because the tag is freed only once it is zero.
  // A completion is taken only while its tag waits, and the tag waits only after it was freed, so
  // every completion counted here belongs to the tag's present or last request.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      taken_mark[t] = (mark_q[0] && (mark_slot_q[0] == TAG_W'(t))) ||
          (mark_q[1] && (mark_slot_q[1] == TAG_W'(t)));
      unjudged[t] = (taken_q[t] != '0) || taken_mark[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int t = 0; t < TAGS; t++) begin
        taken_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        logic [1:0] arrive;
        logic       leave;
        for (int pos = 0; pos < 2; pos++) begin
          arrive[pos] = mark_q[pos] && (mark_slot_q[pos] == TAG_W'(t));
        end
        leave = judge_valid && (judge_slot == TAG_W'(t)) && (taken_q[t] != '0);
        taken_q[t] <= taken_q[t] + PEND_W'(arrive[0]) + PEND_W'(arrive[1]) - PEND_W'(leave);
      end
    end
  end

  // Tell the intake, from flops, which tag had its last such completion judged
  assign settle = judge_valid && (taken_q[judge_slot] == PEND_W'(1)) && !taken_mark[judge_slot];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      settled <= 1'b0;
    end else begin
      settled <= settle;
    end
  end

  always_ff @(posedge clk) begin
    settled_slot <= judge_slot;
  end

  // Close an expired tag to the checks once its last early completion is judged
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      closed[t] = expired_q[t] && (pend_q[t] == '0);
    end
  end

endmodule
