// Completion tag ownership checker

module odr_cpl_tag_checker
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic contained,
    input logic release_q,

    // Issue and the free list
    input logic               alloc,
    input logic [  TAG_W-1:0] alloc_idx,
    input logic [    TAG_W:0] fresh,
    input logic [    TAG_W:0] free_count,
    input logic [  TAG_W-1:0] free_rd_ptr,
    input logic [  TAG_W-1:0] free_mem    [TAGS],
    input logic [TAG_IDX_W:0] tags_used,
    input logic [   TAGS-1:0] held,
    input logic [   TAGS-1:0] unjudged,
    input logic               settled,
    input logic [  TAG_W-1:0] settled_slot,

    // Completions, timeouts and fences
    input logic             judge,
    input logic [      7:0] judge_tag,
    input logic             apply_valid,
    input logic             apply_end,
    input logic             unexpected,
    input logic             late,
    input logic             late_valid,
    input logic [ TAGS-1:0] trigger_wait,
    input logic             timeout_fire,
    input logic [TAG_W-1:0] timeout_idx,
    input logic             fence_pop,
    input logic [TAG_W-1:0] fence_idx,

    // Returns to the free list
    input logic                 rd_free_valid,
    input logic [TAG_IDX_W-1:0] rd_free_idx,
    input logic                 wd_go,
    input logic [    TAG_W-1:0] wd_idx,

    // Tag table
    input tag_state_e                 tag_state[TAGS],
    input logic       [TAG_GEN_W-1:0] tag_gen  [TAGS]
);

  logic [     TAGS-1:0] out_q;
  logic [     TAGS-1:0] wait_q;
  logic [     TAGS-1:0] fence_q;
  logic [TAG_GEN_W-1:0] gen_q           [TAGS];
  logic [     TAGS-1:0] held_q;
  logic [TAG_GEN_W-1:0] held_gen_q      [TAGS];

  logic                 judge_known;
  logic [    TAG_W-1:0] judge_slot;
  logic                 expected;
  logic                 late_expected;
  logic                 late_end;
  logic [    TAG_W-1:0] rd_free_slot;
  logic [     TAGS-1:0] returned;
  logic [     TAGS-1:0] misplaced;
  logic [     TAGS-1:0] table_skew;
  logic [     TAGS-1:0] rest_held;
  logic [      TAG_W:0] rest_held_count;

  // Name the events
  assign judge_known = {2'b00, judge_tag[TAG_IDX_W-1:0]} < 8'(TAGS);
  assign judge_slot = judge_tag[TAG_W-1:0];
  assign expected = judge_known && wait_q[judge_slot] && (judge_tag[7:6] == gen_q[judge_slot]);
  assign rd_free_slot = rd_free_idx[TAG_W-1:0];

  // A completion judged in containment matches a tag still waiting in the first contained cycle,
  // or one that containment failed while it waited and that no completion has ended since
  assign late_expected = judge_known &&
      ((wait_q[judge_slot] && (judge_tag[7:6] == gen_q[judge_slot])) ||
       (held_q[judge_slot] && (judge_tag[7:6] == held_gen_q[judge_slot])));
  assign late_end = late && late_valid && apply_end && judge_known;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      returned[tag] = (rd_free_valid && (rd_free_slot == TAG_W'(tag))) ||
          (wd_go && (wd_idx == TAG_W'(tag)));
    end
  end

  // Follow every tag from issue to return
  // The generation moves on whenever a request stops waiting, so a late completion of the
  // ended request no longer matches.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_q   <= '0;
      wait_q  <= '0;
      fence_q <= '0;
      held_q  <= '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        gen_q[tag] <= '0;
      end
    end else if (release_q) begin
      out_q   <= '0;
      wait_q  <= '0;
      fence_q <= '0;
      held_q  <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (alloc && (alloc_idx == TAG_W'(tag))) begin
          out_q[tag]  <= 1'b1;
          wait_q[tag] <= !contained;
        end
        if (held_q[tag] && late_end && (judge_slot == TAG_W'(tag))) begin
          held_q[tag] <= 1'b0;
        end
        if (wait_q[tag]) begin
          if (contained) begin
            held_q[tag]     <= !(late_end && (judge_slot == TAG_W'(tag)));
            held_gen_q[tag] <= gen_q[tag];
          end
          if (contained || (timeout_fire && (timeout_idx == TAG_W'(tag)))) begin
            wait_q[tag] <= 1'b0;
            gen_q[tag]  <= gen_q[tag] + 1'b1;
          end else if (judge && judge_known && (judge_slot == TAG_W'(tag)) && apply_valid &&
                       apply_end) begin
            wait_q[tag]  <= 1'b0;
            fence_q[tag] <= 1'b1;
            gen_q[tag]   <= gen_q[tag] + 1'b1;
          end
        end
        if (fence_q[tag] && (contained || (fence_pop && (fence_idx == TAG_W'(tag))))) begin
          fence_q[tag] <= 1'b0;
        end
        if (returned[tag]) begin
          out_q[tag] <= 1'b0;
        end
      end
    end
  end

  // Count the held tags that wait only for their rest, which are not in use
  always_comb begin
    rest_held_count = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      rest_held[tag] = held[tag] && !unjudged[tag] && !(settled && (settled_slot == TAG_W'(tag)));
      rest_held_count += (TAG_W + 1)'(rest_held[tag]);
    end
  end

  // Place every tag exactly once among the fresh, the free list and the outstanding
  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      int places;
      places = int'(out_q[tag]) + int'(held[tag]) + int'(tag >= int'(fresh));
      for (int entry = 0; entry < TAGS; entry++) begin
        logic [TAG_W-1:0] offset;
        offset = TAG_W'(entry) - free_rd_ptr;
        if (((TAG_W + 1)'(offset) < free_count) && (free_mem[entry] == TAG_W'(tag))) begin
          places++;
        end
      end
      misplaced[tag] = places != 1;
      table_skew[tag] = (out_q[tag] != (tag_state[tag] != TAG_FREE)) ||
          (wait_q[tag] != (tag_state[tag] == TAG_WAIT)) ||
          (fence_q[tag] != (tag_state[tag] == TAG_FENCE)) || (gen_q[tag] != tag_gen[tag]);
    end
  end

  // Issue only a tag that is not outstanding
  a_cpl_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !out_q[alloc_idx])
  else $error("odr_cpl: tag %0d issued while outstanding", alloc_idx);
  c_cpl_issue_free :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && (gen_q[alloc_idx] != '0));

  // Retire only an outstanding tag of the matching generation
  a_cpl_retire_wait :
  assert property (@(posedge clk) disable iff (!rst_n) judge && apply_valid |-> expected)
  else $error("odr_cpl: completion with tag %02x retired a tag not waiting for it", judge_tag);
  c_cpl_retire_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      judge && apply_valid && apply_end && (judge_tag[7:6] != '0));

  // Report any other completion as unexpected and leave the tags alone
  a_cpl_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n)
      judge && !expected |-> unexpected && !apply_valid)
  else $error("odr_cpl: completion with tag %02x not reported as unexpected", judge_tag);
  c_cpl_unexpected :
  cover property (@(posedge clk) disable iff (!rst_n)
      judge && judge_known && !expected && out_q[judge_slot]);

  // Judge a completion received before containment against the tags as they stood at the trigger
  a_cpl_late_match :
  assert property (@(posedge clk) disable iff (!rst_n) late && late_valid |-> late_expected)
  else
    $error(
        "odr_cpl: completion with tag %02x matched a tag that was not waiting at the trigger",
        judge_tag
    );
  c_cpl_late_match :
  cover property (@(posedge clk) disable iff (!rst_n) late_end && held_q[judge_slot]);

  a_cpl_late_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n)
      late && !late_expected |-> unexpected && !late_valid)
  else
    $error(
        "odr_cpl: completion with tag %02x judged in containment not reported as unexpected",
        judge_tag
    );
  c_cpl_late_unexpected :
  cover property (@(posedge clk) disable iff (!rst_n)
      late && judge_known && !late_expected && out_q[judge_slot]);

  a_cpl_late_view :
  assert property (@(posedge clk) disable iff (!rst_n) trigger_wait == (held_q | wait_q))
  else
    $error(
        "odr_cpl: tags %b waiting at the trigger disagree with their events",
        trigger_wait ^ (held_q | wait_q)
    );
  c_cpl_late_view :
  cover property (@(posedge clk) disable iff (!rst_n) contained && (held_q != '0));

  // End a request once, by its completion, its timeout or containment
  a_cpl_timeout_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_fire |-> wait_q[timeout_idx] && !contained &&
      !(judge && apply_valid && apply_end && judge_known && (judge_slot == timeout_idx)))
  else $error("odr_cpl: tag %0d timed out while not waiting", timeout_idx);
  c_cpl_timeout_wait :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_fire);

  a_cpl_fence_once :
  assert property (@(posedge clk) disable iff (!rst_n) fence_pop |-> fence_q[fence_idx])
  else $error("odr_cpl: tag %0d left its fence twice", fence_idx);
  c_cpl_fence_once :
  cover property (@(posedge clk) disable iff (!rst_n) fence_pop);

  // Return a tag once, after its request has ended
  a_cpl_return_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (returned & ~(out_q & ~wait_q & ~fence_q)) == '0)
  else
    $error("odr_cpl: tags %b returned while not ended", returned & ~(out_q & ~wait_q & ~fence_q));
  c_cpl_return_once :
  cover property (@(posedge clk) disable iff (!rst_n) returned != '0);

  // Keep a read's tag return and a configuration write's end in separate cycles
  a_cpl_return_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_free_valid && wd_go))
  else $error("odr_cpl: a read's tag return and a configuration write's end in one cycle");
  c_cpl_return_apart :
  cover property (@(posedge clk) disable iff (!rst_n) (wd_go && $past(
      rd_free_valid
  )) || (rd_free_valid && $past(
      wd_go
  )));

  // Keep every tag in exactly one place
  a_cpl_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count) + 32'(tags_used) + 32'(rest_held_count) == 32'(fresh))
  else
    $error(
        "odr_cpl: %0d free, %0d used and %0d held for a rest with %0d tags issued",
        free_count,
        tags_used,
        rest_held_count,
        fresh
    );
  c_cpl_tag_count :
  cover property (@(posedge clk) disable iff (!rst_n) (free_count != '0) && (tags_used != '0));

  a_cpl_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) misplaced == '0)
  else $error("odr_cpl: tags %b lost or held twice", misplaced);
  c_cpl_one_place :
  cover property (@(posedge clk) disable iff (!rst_n) fresh == (TAG_W + 1)'(TAGS));

  // Keep the table in step with the events
  a_cpl_table_events :
  assert property (@(posedge clk) disable iff (!rst_n) table_skew == '0)
  else $error("odr_cpl: tag states %b disagree with their events", table_skew);
  c_cpl_table_events :
  cover property (@(posedge clk) disable iff (!rst_n) (fence_q != '0) && contained);

endmodule

bind odr_cpl odr_cpl_tag_checker #(
    .TAGS(TAGS)
) u_cpl_tag_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .contained    (ctl.contained),
    .release_q    (release_q),
    .alloc        (alloc),
    .alloc_idx    (alloc_idx),
    .fresh        (u_intake.fresh_q),
    .free_count   (u_intake.u_free.count),
    .free_rd_ptr  (u_intake.u_free.rd_ptr),
    .free_mem     (u_intake.u_free.mem),
    .tags_used    (tags_used),
    .held         (u_intake.held_q),
    .unjudged     (unjudged),
    .settled      (settled),
    .settled_slot (settled_slot),
    .judge        (u_check.live),
    .judge_tag    (u_check.h.tag),
    .apply_valid  (apply_valid),
    .apply_end    (apply_end),
    .unexpected   (check_evt[odr_pkg::ERR_CPL_UNEXP]),
    .late         (u_check.judge && ctl.contained),
    .late_valid   (late_valid),
    .trigger_wait (trigger_wait_q),
    .timeout_fire (timeout_fire),
    .timeout_idx  (timeout_slot),
    .fence_pop    (fence_pop),
    .fence_idx    (fence_idx),
    .rd_free_valid(rd_free_valid),
    .rd_free_idx  (rd_free_idx),
    .wd_go        (wd_go),
    .wd_idx       (wd_idx),
    .tag_state    (state_q),
    .tag_gen      (gen_q)
);
