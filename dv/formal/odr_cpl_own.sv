// Tag ownership properties

module odr_cpl_own
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS  = 8,
    localparam int TAG_W = $clog2(TAGS),
    localparam int NP_W  = 2 + (ADDR_W - 2) + 16 + NP_LEN_W + 4 + 4 + 32 + AXI_ID_W +
        HOST_B_SLOT_W + $bits(rd_shape_t)
) (
    input logic clk,
    input logic rst_n,

    // Tag under watch, any value held from the first cycle
    input logic [TAG_W-1:0] watch,

    // Unit interfaces
    input logic                contained,
    input logic                release_pulse,
    input logic                cpl_idle,
    input logic                cpl_valid,
    input logic                cpl_ready,
    input logic                cpl_sop,
    input logic                cpl_eop,
    input logic                cpl_data,
    input logic [         6:0] cpl_lower,
    input logic [         9:0] cpl_len,
    input logic                np_valid,
    input logic                np_ready,
    input logic [    NP_W-1:0] np_payload,
    input logic [         1:0] np_kind,
    input logic                sel_valid,
    input logic                sel_ready,
    input logic [AXI_ID_W-1:0] sel_id,
    input logic [ AXI_IDS-1:0] head_ready,
    input logic [ TAG_IDX_W:0] tags_used,
    input logic [     TAGS-1:0] held,
    input logic [     TAGS-1:0] unjudged,
    input logic                 settled,
    input logic [    TAG_W-1:0] settled_slot,

    input logic [     TAGS-1:0] resting,
    input logic                 rest_over,
    input logic [    TAG_W-1:0] rest_idx,
    input logic                 sweep_join,
    input logic [    TAG_W-1:0] sweep_idx,

    // Tag events inside the unit
    input logic                 release_q,
    input logic                 alloc,
    input logic [    TAG_W-1:0] alloc_idx,
    input logic [      TAG_W:0] fresh,
    input logic [      TAG_W:0] free_count,
    input logic [    TAG_W-1:0] free_rd_ptr,
    input logic [    TAG_W-1:0] free_mem     [TAGS],
    input logic                 judge,
    input logic [          7:0] judge_tag,
    input logic                 apply_valid,
    input logic                 apply_end,
    input logic                 unexpected,
    input logic                 late,
    input logic                 late_valid,
    input logic                 timeout_fire,
    input logic [    TAG_W-1:0] timeout_idx,
    input logic                 fence_pop,
    input logic [    TAG_W-1:0] fence_idx,
    input logic                 rd_free_valid,
    input logic [TAG_IDX_W-1:0] rd_free_idx,
    input logic                 wd_go,
    input logic [    TAG_W-1:0] wd_idx,
    input tag_state_e           tag_state    [TAGS],
    input logic [TAG_GEN_W-1:0] tag_gen      [TAGS],
    input logic [     TAGS-1:0] trigger_wait
);

  logic             init_q = 1'b1;
  logic [TAG_W-1:0] watch_q;
  logic             np_stall_q;
  logic             packet_q;
  logic [      7:0] beats_q;
  logic [      7:0] beats;
  logic [NP_W-1:0]  np_payload_q;
  logic             contained_q;
  logic             release_pulse_q;

  logic             issue;
  logic             judged;
  logic             judge_known;
  logic             cpl_end;
  logic             timeout;
  logic             fenced;
  logic             returned;
  logic             expected;
  logic             late_judged;
  logic             late_end;
  logic             late_expected;
  logic             failed;
  logic             rest_done;
  logic             failed_q;
  logic             rest_new_q;
  logic             rest_over_q;
  logic             swept;
  logic [TAG_W+1:0] queued;
  logic [TAG_W+1:0] places;
  logic [  TAG_W:0] parked;

  logic                 out_q;
  logic                 wait_q;
  logic                 fence_q;
  logic [TAG_GEN_W-1:0] gen_q;
  logic                 turned_q;
  logic [TAG_GEN_W-1:0] gen_last_q;
  logic                 held_q;
  logic [TAG_GEN_W-1:0] held_gen_q;
  logic                 rest_q;

  // Hold the first cycle in reset
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Hold the watched tag for the whole run
  always_ff @(posedge clk) begin
    watch_q <= watch;
  end

  always_comb begin
    if (!init_q) begin
      assume (watch == watch_q);
    end
  end

  // Remember the interface state of the last cycle
  always_ff @(posedge clk) begin
    np_stall_q      <= rst_n && np_valid && !np_ready;
    np_payload_q    <= np_payload;
    contained_q     <= rst_n && contained;
    release_pulse_q <= release_pulse;
  end

  // Assume the request source keeps valid and payload until ready
  always_comb begin
    if (rst_n && np_stall_q) begin
      assume (np_valid && (np_payload == np_payload_q));
    end
    assume (np_kind != 2'd3);
  end

  // Assume completions arrive whole, each starting with its sop beat
  // A completion takes one beat per 32-byte block that its payload touches, at most 256 bytes.
  // The stream keeps its framing across a release, so the tracker also sees the later beats of a
  // completion whose first beat its flush dropped.
  assign beats = cpl_data ? 8'((11'(cpl_lower[4:2]) + 11'(cpl_len) + 11'd7) >> 3) :
      8'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_q <= 1'b0;
    end else if (cpl_valid && cpl_ready) begin
      packet_q <= !cpl_eop;
      beats_q  <= (cpl_sop ? beats : beats_q) - 1'b1;
    end
  end

  always_comb begin
    if (rst_n && cpl_valid) begin
      assume (cpl_sop == !packet_q);
      assume (cpl_eop == ((cpl_sop ? beats : beats_q) == 8'd1));
      if (cpl_sop && cpl_data) begin
        assume ((cpl_len != '0) && (cpl_len <= 10'd64));
      end
    end
  end

  // Assume the read return selects only ready heads
  always_comb begin
    if (sel_valid && sel_ready) begin
      assume (head_ready[sel_id]);
    end
  end

  // Assume containment holds until a release of a drained tracker
  always_comb begin
    if (rst_n && contained_q && !release_pulse_q) begin
      assume (contained);
    end
    if (release_pulse) begin
      assume (contained && cpl_idle);
    end
  end

  // Name the events of the watched tag
  assign issue       = alloc && (alloc_idx == watch);
  assign judge_known = {2'b00, judge_tag[TAG_IDX_W-1:0]} < 8'(TAGS);
  assign judged      = judge && judge_known && (judge_tag[TAG_W-1:0] == watch);
  assign cpl_end     = judged && apply_valid && apply_end;
  assign timeout     = timeout_fire && (timeout_idx == watch);
  assign fenced      = fence_pop && (fence_idx == watch);
  assign returned    = (rd_free_valid && (rd_free_idx == TAG_IDX_W'(watch))) ||
      (wd_go && (wd_idx == watch));
  assign expected    = wait_q && (judge_tag[7:6] == gen_q);

  // Name the start and the end of a rest of the watched index, and its sweep onto the list
  assign failed    = !release_q && wait_q && timeout && !contained;
  assign rest_done = rest_q && !failed_q && !resting[watch];
  assign swept     = sweep_join && (sweep_idx == watch);

  // Name the completions judged in containment, which see the tag as it stood at the trigger
  assign late_judged   = late && judge_known && (judge_tag[TAG_W-1:0] == watch);
  assign late_end      = late_judged && late_valid && apply_end;
  assign late_expected = (wait_q && (judge_tag[7:6] == gen_q)) ||
      (held_q && (judge_tag[7:6] == held_gen_q));

  // Follow the watched tag from issue to return
  // The generation moves on whenever a request stops waiting, so a late completion of the ended
  // request no longer matches.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_q   <= 1'b0;
      wait_q  <= 1'b0;
      fence_q <= 1'b0;
      gen_q   <= '0;
    end else if (release_q) begin
      out_q   <= 1'b0;
      wait_q  <= 1'b0;
      fence_q <= 1'b0;
    end else begin
      if (issue) begin
        out_q  <= 1'b1;
        wait_q <= !contained;
      end
      if (wait_q) begin
        if (contained || timeout) begin
          wait_q <= 1'b0;
          gen_q  <= gen_q + 1'b1;
        end else if (cpl_end) begin
          wait_q  <= 1'b0;
          fence_q <= 1'b1;
          gen_q   <= gen_q + 1'b1;
        end
      end
      if (fence_q && (contained || fenced)) begin
        fence_q <= 1'b0;
      end
      if (returned) begin
        out_q <= 1'b0;
      end
    end
  end

  // Follow the watched tag as the completion checks see it in containment
  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      held_q <= 1'b0;
    end else if (wait_q && contained) begin
      held_q     <= !late_end;
      held_gen_q <= gen_q;
    end else if (late_end) begin
      held_q <= 1'b0;
    end
  end

  // Follow the rest of the watched index
  // The rest starts in the cycle after the timeout, and the flag of the design rises a cycle
  // later. The model follows the rest for as long as the flag then stays up.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_q    <= 1'b0;
      rest_new_q  <= 1'b0;
      rest_q      <= 1'b0;
      rest_over_q <= 1'b0;
    end else begin
      failed_q    <= failed;
      rest_new_q  <= failed_q;
      rest_q      <= failed || (rest_q && (failed_q || resting[watch]));
      rest_over_q <= rest_over && (rest_idx == watch);
    end
  end

  // Note a full turn of the watched tag's generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_last_q <= '0;
      turned_q   <= 1'b0;
    end else begin
      gen_last_q <= gen_q;
      if ((gen_last_q == '1) && (gen_q == '0)) begin
        turned_q <= 1'b1;
      end
    end
  end

  // Count the held indices that no completion holds, which wait for their rest alone
  always_comb begin
    parked = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      parked = parked + (TAG_W + 1)'(held[tag] && !unjudged[tag] &&
          !(settled && (settled_slot == TAG_W'(tag))));
    end
  end

  // Count the watched tag in the free list
  always_comb begin
    queued = '0;
    for (int entry = 0; entry < TAGS; entry++) begin
      logic [TAG_W-1:0] offset;
      offset = TAG_W'(entry) - free_rd_ptr;
      if (((TAG_W + 1)'(offset) < free_count) && (free_mem[entry] == watch)) begin
        queued = queued + 1'b1;
      end
    end
    places = queued + (TAG_W + 2)'(out_q) + (TAG_W + 2)'(held[watch]) +
        (TAG_W + 2)'({1'b0, watch} >= fresh);
  end

  // Check ownership
  always_comb begin
    if (rst_n && !init_q) begin
      // Issue only a tag that is not outstanding, and only once every completion that the screen
      // took for its last request has been judged
      a_cpl_issue_free : assert (!issue || !out_q);
      a_cpl_issue_judged : assert (!issue || !unjudged[watch]);
      a_cpl_held_out : assert (!held[watch] || !out_q);
      a_cpl_issue_rest : assert (!issue || !resting[watch]);

      // Retire only an outstanding tag of the matching generation
      a_cpl_retire_known : assert (!(judge && apply_valid) || judge_known);
      a_cpl_retire_wait : assert (!(judged && apply_valid) || expected);

      // Report any other completion as unexpected and leave the tag alone
      a_cpl_unexpected_range : assert (!(judge && !judge_known) || (unexpected && !apply_valid));
      a_cpl_unexpected_tag : assert (!(judged && !expected) || (unexpected && !apply_valid));

      // End a request once, by its completion, its timeout or containment
      a_cpl_timeout_wait : assert (!timeout || (wait_q && !cpl_end && !contained));
      a_cpl_fence_once : assert (!fenced || fence_q);

      // Return a tag once, after its request has ended
      a_cpl_return_once : assert (!returned || (out_q && !wait_q && !fence_q));

      // Keep every tag in exactly one place
      a_cpl_tag_count :
      assert (32'(TAGS) - 32'(fresh) + 32'(free_count) + 32'(tags_used) + 32'(parked) ==
          32'(TAGS));
      a_cpl_one_place : assert (places == (TAG_W + 2)'(1));
      a_cpl_list_once : assert (queued <= (TAG_W + 2)'(1));

      // Rest after every timeout, until an examination or containment ends the rest
      // A timeout in the trigger cycle would start its rest in the first contained cycle, which
      // ends every rest, so the flag then never rises.
      a_cpl_rest_start : assert (!rest_new_q || resting[watch] || contained_q);
      a_cpl_rest_end : assert (!rest_done || rest_over_q || contained_q);

      // Keep the table in step with the events
      a_cpl_state_out : assert (out_q == (tag_state[watch] != TAG_FREE));
      a_cpl_state_wait : assert (wait_q == (tag_state[watch] == TAG_WAIT));
      a_cpl_state_fence : assert (fence_q == (tag_state[watch] == TAG_FENCE));
      a_cpl_state_gen : assert (gen_q == tag_gen[watch]);

      // Judge a completion received before containment against the tag at the trigger
      a_cpl_late_match : assert (!(late_judged && late_valid) || late_expected);
      a_cpl_late_unexpected : assert (!(late_judged && !late_expected) ||
          (unexpected && !late_valid));
      a_cpl_late_range : assert (!(late && !judge_known) || (unexpected && !late_valid));
      a_cpl_late_table : assert (!late || !apply_valid);
      a_cpl_state_held : assert (trigger_wait[watch] == (held_q || wait_q));
      a_cpl_held_gen : assert (!held_q || (!wait_q && (gen_q == held_gen_q + 1'b1)));
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_n && !init_q) begin
      c_cpl_reissue : cover (issue && (32'(fresh) == TAGS));
      c_cpl_held : cover (held[watch] && !contained);
      c_cpl_timeout : cover (timeout);
      c_cpl_stale : cover (judged && !expected && wait_q && (gen_q != '0) &&
          (judge_tag[7:6] == gen_q - 1'b1));
      c_cpl_turn : cover (turned_q && judged && apply_valid && apply_end);
      c_cpl_return : cover (returned && (tags_used == (TAG_IDX_W + 1)'(TAGS)));
      c_cpl_late_end : cover (late_end && held_q);
      c_cpl_late_stale : cover (late_judged && !late_expected && out_q &&
          (judge_tag[7:6] == gen_q - 1'b1));
      c_cpl_rest_end_held : cover (rest_done && !contained_q && held[watch] && unjudged[watch]);
      c_cpl_rest_settle :
      cover (rest_done && !contained_q && held[watch] && settled && (settled_slot == watch));
      c_cpl_rest_contain : cover (rest_done && contained_q && !rest_new_q && held[watch]);
      c_cpl_rest_sweep : cover (swept);
    end
  end

endmodule
