// Completion tracker checker

module odr_cpl_checker
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter int SEQ_W = 5
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      contained,
    input logic                                      release_pulse,
    input logic                                      cpl_idle,
    input logic       [  TAG_IDX_W:0]                tags_used,
    input tag_state_e                                tag_state        [NP_TAGS],
    input logic       [TAG_GEN_W-1:0]                tag_gen          [NP_TAGS],
    input logic       [  NP_TAGS-1:0]                tag_failed,
    input logic                                      alloc,
    input logic       [TAG_IDX_W-1:0]                alloc_idx,
    input logic                                      rd_free_valid,
    input logic       [TAG_IDX_W-1:0]                rd_free_idx,
    input logic                                      wd_go,
    input logic       [TAG_IDX_W-1:0]                wd_idx,
    input logic                                      timeout_fire,
    input logic       [TAG_IDX_W-1:0]                timeout_idx,
    input logic                                      timeout_race,
    input logic                                      scan_valid,
    input logic       [TAG_IDX_W-1:0]                scan_idx,
    input logic       [          1:0]                look_start,
    input logic       [          1:0]                look_waiting,
    input logic       [          1:0][          7:0] look_tag,
    input logic                                      judge_waiting,
    input logic                                      fence_waiting,
    input logic                                      fence_wr_reached,
    input logic                                      fence_msi_reached,
    input logic                                      fence_pop,
    input logic       [          7:0]                judge_tag,
    input logic                                      apply_valid,
    input logic                                      apply_end,
    input logic                                      late_valid,
    input logic                                      cut_end,
    input logic                                      cut_sop,
    input logic       [TAG_IDX_W-1:0]                cut_idx,
    input logic       [TAG_GEN_W-1:0]                cut_gen,
    input logic       [  NP_TAGS-1:0]                held,
    input logic                                      wq_push,
    input logic       [          7:0]                wq_push_addr,
    input logic                                      sel_valid,
    input logic                                      sel_ready,
    input logic       [ AXI_ID_W-1:0]                sel_id,
    input logic       [  AXI_IDS-1:0]                head_ready,
    input logic                                      err_all_ones,
    input logic                                      beat_valid,
    input logic                                      beat_ready,
    input logic                                      beat_last,
    input logic       [   DATA_W-1:0]                beat_data,
    input logic       [          1:0]                beat_resp,
    input logic       [          1:0]                queue_resp,
    input logic                                      word_issue,
    input logic                                      word_stored,
    input logic                                      word_arrive,
    input logic                                      word_offer,
    input logic                                      word_room,
    input logic                                      ram_read,
    input logic       [          7:0]                ram_read_addr,
    input logic                                      word_take,
    input logic       [          7:0]                word_take_addr,
    input logic                                      stage_word,
    input logic       [          7:0]                stage_addr,
    input logic                                      npreq_valid,
    input logic                                      npreq_ready,
    input logic       [          7:0]                npreq_tag,
    input logic       [    SEQ_W-1:0]                npreq_stamp,
    input logic                                      npreq_reached,
    input logic       [          8:0]                end_byte         [NP_TAGS],
    input logic                                      tick_us,
    input logic       [         19:0]                timeout_us,
    input logic       [  NP_TAGS-1:0]                resting,
    input logic       [  NP_TAGS-1:0]                unjudged,
    input logic                                      settled,
    input logic       [TAG_IDX_W-1:0]                settled_slot,
    input logic       [          2:0]                free_push,
    input logic       [          2:0][TAG_IDX_W-1:0] free_push_idx
);

  logic [  TAG_IDX_W:0] busy_count;
  logic [  NP_TAGS-1:0] gen_step;
  logic [  NP_TAGS-1:0] fail_now;
  logic [TAG_GEN_W-1:0] gen_q            [NP_TAGS];
  logic [  NP_TAGS-1:0] gen_ok;
  logic                 settled_q;
  logic [TAG_IDX_W-1:0] wq_tag;
  logic [          1:0] wq_word;
  logic [   DATA_W-1:0] fail_data;
  logic [          1:0] fail_resp;
  logic [          4:0] early_q          [NP_TAGS];
  logic [  NP_TAGS-1:0] late_q;
  logic [  NP_TAGS-1:0] again_q;
  logic [TAG_IDX_W-1:0] judge_slot;
  logic                 judge_late;
  logic [          4:0] early_max;
  logic [          4:0] taken_q          [NP_TAGS];
  logic [  NP_TAGS-1:0] taken_now;
  logic [  NP_TAGS-1:0] taken_was;
  logic [  NP_TAGS-1:0] held_was;
  logic [  NP_TAGS-1:0] held_early;
  logic [  NP_TAGS-1:0] tag_free;
  logic [  TAG_IDX_W:0] held_count;
  logic [          4:0] taken_max;
  logic                 cut_owned;

  // Rests
  logic [  NP_TAGS-1:0] judge_held;
  logic [  NP_TAGS-1:0] fail_now_rest;
  logic [  NP_TAGS-1:0] fail_q;
  logic [  NP_TAGS-1:0] begin_q;
  logic [  NP_TAGS-1:0] rest_model_q;
  logic [  NP_TAGS-1:0] rested_q;
  logic                 rest_contained_q;
  logic [         31:0] ticks_q;
  logic [         31:0] rest_stamp_q     [NP_TAGS];
  logic                 exam_on_q;
  logic [TAG_IDX_W-1:0] exam_idx_q;
  logic                 exam_end;
  logic [  NP_TAGS-1:0] pushed;
  logic [  NP_TAGS-1:0] pushed_twice;
  logic [  NP_TAGS-1:0] due;
  logic                 due_any;
  logic [TAG_IDX_W-1:0] due_low;
  logic                 due_any_q;
  logic [TAG_IDX_W-1:0] due_low_q;
  logic                 release_was_q;
  logic                 sweep_was_q;
  logic [TAG_IDX_W-1:0] sweep_was_idx_q;

  // Unpack the tag table
  // A request stops waiting by containment, by its timeout or by a completion that ends it, and
  // its generation then advances once.
  // A held tag is counted in use only while a completion taken for it is on its way, up to the
  // cycle of its settle report, and not for its rest
  always_comb begin
    busy_count = '0;
    held_count = '0;
    for (int t = 0; t < NP_TAGS; t++) begin
      judge_held[t] = held[t] && (unjudged[t] || (settled && (settled_slot == TAG_IDX_W'(t))));
      busy_count += (TAG_IDX_W + 1)'(tag_state[t] != TAG_FREE);
      held_count += (TAG_IDX_W + 1)'(judge_held[t]);
      fail_now[t] = (tag_state[t] == TAG_WAIT) && (contained ||
          (timeout_fire && (timeout_idx == TAG_IDX_W'(t))) ||
          (apply_valid && apply_end && (judge_tag[TAG_IDX_W-1:0] == TAG_IDX_W'(t))));
    end
  end

  // Compare every generation with its value a cycle earlier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_step  <= '0;
      settled_q <= 1'b0;
    end else begin
      gen_step  <= fail_now;
      settled_q <= 1'b1;
    end
    for (int t = 0; t < NP_TAGS; t++) begin
      gen_q[t] <= tag_gen[t];
    end
  end

  always_comb begin
    for (int t = 0; t < NP_TAGS; t++) begin
      gen_ok[t] = gen_step[t] ? (tag_gen[t] == gen_q[t] + 1'b1) : (tag_gen[t] == gen_q[t]);
    end
  end

  // Allocate only a free tag
  a_cpl_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> (tag_state[alloc_idx] == TAG_FREE))
  else $error("odr_cpl: tag %0d allocated while in use", alloc_idx);
  c_cpl_alloc_free :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && (tags_used == (TAG_IDX_W + 1)'(NP_TAGS - 1)));

  // Free a tag once, from its ready state, by one path at a time
  a_cpl_free_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_free_valid |-> (tag_state[rd_free_idx] == TAG_READY))
  else $error("odr_cpl: tag %0d freed by the read return while not ready", rd_free_idx);
  c_cpl_free_ready :
  cover property (@(posedge clk) disable iff (!rst_n) rd_free_valid && alloc);

  a_cpl_free_wdone :
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_go |-> ((tag_state[wd_idx] == TAG_READY) && !(rd_free_valid && (rd_free_idx == wd_idx))))
  else $error("odr_cpl: tag %0d freed by a write response while not ready", wd_idx);
  c_cpl_free_wdone :
  cover property (@(posedge clk) disable iff (!rst_n) wd_go);

  a_cpl_free_gone :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free_valid |=> (tag_state[$past(
      rd_free_idx
  )] == TAG_FREE) || $past(
      release_pulse
  ))
  else $error("odr_cpl: tag %0d still held after its last beat", $past(rd_free_idx));
  c_cpl_free_gone :
  cover property (@(posedge clk) disable iff (!rst_n) rd_free_valid && (rd_free_idx == '1));

  // Count the tags in use, held ones among them
  a_cpl_tags_used :
  assert property (@(posedge clk) disable iff (!rst_n) tags_used == busy_count + held_count)
  else
    $error(
        "odr_cpl: tags_used %0d with %0d tags outstanding and %0d held",
        tags_used,
        busy_count,
        held_count
    );
  c_cpl_tags_used :
  cover property (@(posedge clk) disable iff (!rst_n) tags_used == (TAG_IDX_W + 1)'(NP_TAGS));
  c_cpl_tags_rest :
  cover property (@(posedge clk) disable iff (!rst_n) (held & resting & ~judge_held) != '0);

  // Advance a generation exactly when its request stops waiting
  a_cpl_gen_advance :
  assert property (@(posedge clk) disable iff (!rst_n) (settled_q && !$past(
      release_pulse
  )) |-> (gen_ok == '1))
  else $error("odr_cpl: generation change %b does not follow failures", ~gen_ok);
  c_cpl_gen_advance :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_fire);

  // Let a final completion win over the timeout of its cycle
  a_cpl_timeout_race :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_race |-> !timeout_fire)
  else
    $error("odr_cpl: tag %0d timed out with its final completion in the same cycle", timeout_idx);
  c_cpl_timeout_race :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_race);

  c_cpl_gen_contain :
  cover property (@(posedge clk) disable iff (!rst_n) (gen_step != '0) && contained);

  // Count per tag the completions that the screen took while the tag waited and before its
  // timeout cycle, less those judged since
  always_ff @(posedge clk) begin
    if (!rst_n || release_pulse) begin
      for (int t = 0; t < NP_TAGS; t++) begin
        early_q[t] <= '0;
      end
      late_q  <= '0;
      again_q <= '0;
    end else begin
      for (int t = 0; t < NP_TAGS; t++) begin
        int count;
        count = int'(early_q[t]);
        for (int pos = 0; pos < 2; pos++) begin
          if (look_start[pos] && look_waiting[pos] && !late_q[t] &&
              (look_tag[pos][TAG_IDX_W-1:0] == TAG_IDX_W'(t))) begin
            count++;
          end
        end
        if (judge_waiting && (judge_slot == TAG_IDX_W'(t)) && (early_q[t] != '0) &&
            (contained || (judge_tag[7:6] == tag_gen[t]))) begin
          count--;
        end
        if (alloc && !contained && (alloc_idx == TAG_IDX_W'(t))) begin
          early_q[t] <= '0;
        end else begin
          early_q[t] <= 5'(count);
        end
        if (scan_valid && (scan_idx == TAG_IDX_W'(t)) && (tag_state[t] == TAG_WAIT)) begin
          late_q[t]  <= 1'b1;
          again_q[t] <= late_q[t];
        end else if (alloc && !contained && (alloc_idx == TAG_IDX_W'(t))) begin
          late_q[t]  <= 1'b0;
          again_q[t] <= 1'b0;
        end
      end
    end
  end

  assign judge_slot = judge_tag[TAG_IDX_W-1:0];
  assign judge_late = judge_waiting && late_q[judge_slot] && (early_q[judge_slot] == '0);

  always_comb begin
    early_max = '0;
    for (int t = 0; t < NP_TAGS; t++) begin
      if (early_q[t] > early_max) begin
        early_max = early_q[t];
      end
    end
  end

  // Hold a timeout until every completion received by its timeout cycle is judged, or until the
  // next examination of its tag
  a_cpl_timeout_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_fire |-> (early_q[timeout_idx] == '0) || again_q[timeout_idx])
  else
    $error(
        "odr_cpl: tag %0d timed out with %0d completions of its timeout cycle or earlier unjudged",
        timeout_idx,
        early_q[timeout_idx]
    );
  c_cpl_timeout_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      scan_valid && (tag_state[scan_idx] == TAG_WAIT) && (early_q[scan_idx] != '0));
  c_cpl_timeout_bound :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_fire && (early_q[timeout_idx] != '0));

  // Apply no completion received after the timeout cycle of its tag
  a_cpl_timeout_late :
  assert property (@(posedge clk) disable iff (!rst_n) judge_late |-> !apply_valid && !late_valid)
  else $error("odr_cpl: completion with tag %02x applied after its timeout cycle", judge_tag);
  c_cpl_timeout_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      judge_late && (tag_state[judge_slot] == TAG_WAIT));

  // Keep the completions in flight of one tag within the hold's count
  a_cpl_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) early_max < 5'd16)
  else $error("odr_cpl: %0d completions of one tag between the screen and the checks", early_max);
  c_cpl_hold_room :
  cover property (@(posedge clk) disable iff (!rst_n) early_max >= 5'd2);

  // Count per tag every completion that the screen took while the tag waited, less those judged
  always_ff @(posedge clk) begin
    if (!rst_n || release_pulse) begin
      for (int t = 0; t < NP_TAGS; t++) begin
        taken_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NP_TAGS; t++) begin
        int count;
        count = int'(taken_q[t]);
        for (int pos = 0; pos < 2; pos++) begin
          if (look_start[pos] && look_waiting[pos] &&
              (look_tag[pos][TAG_IDX_W-1:0] == TAG_IDX_W'(t))) begin
            count++;
          end
        end
        if (judge_waiting && (judge_slot == TAG_IDX_W'(t)) && (taken_q[t] != '0)) begin
          count--;
        end
        taken_q[t] <= 5'(count);
      end
    end
  end

  always_comb begin
    taken_max = '0;
    for (int t = 0; t < NP_TAGS; t++) begin
      taken_now[t] = taken_q[t] != '0;
      tag_free[t]  = tag_state[t] == TAG_FREE;
      if (taken_q[t] > taken_max) begin
        taken_max = taken_q[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    taken_was <= taken_now;
    held_was  <= held;
  end

  // Give a tag to a new request only once every completion taken for its last one is judged
  a_cpl_issue_judged :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !taken_now[alloc_idx])
  else
    $error(
        "odr_cpl: tag %0d given out with %0d completions of its last request unjudged",
        alloc_idx,
        taken_q[alloc_idx]
    );
  c_cpl_issue_judged :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && held_was[alloc_idx]);

  // Hold an ended tag only while such a completion is on its way, or while it rests or waits for
  // the sweep after its rest
  assign held_early = held & ~taken_now & ~taken_was & ~resting & ~rested_q;

  a_cpl_held_taken :
  assert property (@(posedge clk) disable iff (!rst_n || release_pulse) held_early == '0)
  else $error("odr_cpl: tags %b held with no completion on its way", held_early);
  c_cpl_held_taken :
  cover property (@(posedge clk) disable iff (!rst_n) (held != '0) && !contained);

  // Hold only a tag that no request has
  a_cpl_held_free :
  assert property (@(posedge clk) disable iff (!rst_n) (held & ~tag_free) == '0)
  else $error("odr_cpl: tags %b held while in use", held & ~tag_free);
  c_cpl_held_free :
  cover property (@(posedge clk) disable iff (!rst_n) (held != '0) ##1 (held == '0));

  // Keep the completions taken and not judged of one tag within the count
  a_cpl_taken_room :
  assert property (@(posedge clk) disable iff (!rst_n) taken_max < 5'd16)
  else $error("odr_cpl: %0d completions of one tag taken and not judged", taken_max);
  c_cpl_taken_room :
  cover property (@(posedge clk) disable iff (!rst_n) taken_max >= 5'd2);

  // Follow every rest by the rules of the specification
  // A request that fails by its timeout stops waiting in the cycle after the error cycle, and its
  // rest counts the ticks after that cycle. The rest ends at the first examination of its index
  // after the tick that makes the count pass CPL_TIMEOUT, or in the first contained cycle. Index i
  // is examined in cycle 64 k + i + 1 after reset, and in cycle 64 k + i + 2 after the cycle of a
  // release.
  always_comb begin
    for (int t = 0; t < NP_TAGS; t++) begin
      fail_now_rest[t] = (tag_state[t] == TAG_WAIT) && timeout_fire &&
          (timeout_idx == TAG_IDX_W'(t));
    end
  end

  assign exam_end = exam_on_q && rest_model_q[exam_idx_q] &&
      ((ticks_q - rest_stamp_q[exam_idx_q]) > 32'(timeout_us));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_q           <= '0;
      begin_q          <= '0;
      rest_model_q     <= '0;
      rested_q         <= '0;
      rest_contained_q <= 1'b0;
      ticks_q          <= '0;
      exam_on_q        <= 1'b0;
      exam_idx_q       <= '1;
    end else begin
      fail_q   <= fail_now_rest;
      begin_q  <= fail_q;
      ticks_q  <= ticks_q + 32'(tick_us);
      rested_q <= resting | (rested_q & held);
      for (int t = 0; t < NP_TAGS; t++) begin
        if (contained) begin
          rest_model_q[t] <= 1'b0;
        end else if (fail_q[t]) begin
          rest_model_q[t] <= 1'b1;
          rest_stamp_q[t] <= ticks_q + 32'(tick_us);
        end else if (exam_end && (exam_idx_q == TAG_IDX_W'(t))) begin
          rest_model_q[t] <= 1'b0;
        end
      end
      if (contained && (resting != '0)) begin
        rest_contained_q <= 1'b1;
      end else if (release_pulse) begin
        rest_contained_q <= 1'b0;
      end
      if (release_pulse) begin
        exam_on_q  <= 1'b0;
        exam_idx_q <= '1;
      end else begin
        exam_on_q  <= 1'b1;
        exam_idx_q <= exam_idx_q + 1'b1;
      end
    end
  end

  // Start a rest as the request stops waiting, and end it by the rule
  a_cpl_rest_start :
  assert property (@(posedge clk) disable iff (!rst_n) resting == rest_model_q)
  else $error("odr_cpl: tags %b resting against %b by the rule", resting, rest_model_q);
  c_cpl_rest_start :
  cover property (@(posedge clk) disable iff (!rst_n) begin_q != '0);
  c_cpl_rest_contain :
  cover property (@(posedge clk) disable iff (!rst_n) contained && (resting != '0));

  // Leave no rest to a release
  a_cpl_rest_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_pulse |-> (resting == '0))
  else $error("odr_cpl: release with tags %b resting", resting);
  c_cpl_rest_release :
  cover property (@(posedge clk) disable iff (!rst_n) release_pulse && rest_contained_q);

  // Give no resting index to a request
  always_ff @(posedge clk) begin
    sweep_was_q     <= rst_n && free_push[2];
    sweep_was_idx_q <= free_push_idx[2];
  end

  a_cpl_rest_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !resting[alloc_idx])
  else $error("odr_cpl: tag %0d given out while its index rests", alloc_idx);
  c_cpl_rest_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc && sweep_was_q && (sweep_was_idx_q == alloc_idx));

  // List a tag once a cycle, and never while it rests or awaits a judgement
  always_comb begin
    pushed = '0;
    pushed_twice = '0;
    for (int port = 0; port < 3; port++) begin
      for (int t = 0; t < NP_TAGS; t++) begin
        if (free_push[port] && (free_push_idx[port] == TAG_IDX_W'(t))) begin
          pushed_twice[t] = pushed[t];
          pushed[t] = 1'b1;
        end
      end
    end
  end

  a_cpl_rest_join :
  assert property (@(posedge clk) disable iff (!rst_n) pushed_twice == '0)
  else $error("odr_cpl: tags %b listed twice in one cycle", pushed_twice);
  c_cpl_rest_join :
  cover property (@(posedge clk) disable iff (!rst_n)
      settled && held[settled_slot] && resting[settled_slot]);

  a_cpl_join_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (pushed & (resting | unjudged)) == '0)
  else
    $error(
        "odr_cpl: tags %b listed while resting or awaiting a judgement",
        pushed & (resting | unjudged)
    );
  c_cpl_join_clear :
  cover property (@(posedge clk) disable iff (!rst_n) free_push[2] && (free_push[1:0] != '0));

  // List the lowest held tag that nothing keeps off the list in the next cycle, one a cycle and
  // behind the other ports
  always_comb begin
    due = held & ~resting & ~unjudged & ~pushed;
    due_any = |due;
    due_low = '0;
    for (int t = NP_TAGS - 1; t >= 0; t--) begin
      if (due[t]) begin
        due_low = TAG_IDX_W'(t);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_any_q     <= 1'b0;
      release_was_q <= 1'b0;
    end else begin
      due_any_q     <= due_any;
      release_was_q <= release_pulse;
    end
    due_low_q <= due_low;
  end

  a_cpl_rest_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_was_q |-> (free_push[2] == due_any_q) &&
      (!free_push[2] || (free_push_idx[2] == due_low_q)))
  else
    $error(
        "odr_cpl: rested tag %0d listed %0d, expected %0d for tag %0d",
        free_push_idx[2],
        free_push[2],
        due_any_q,
        due_low_q
    );
  c_cpl_rest_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) free_push[2] && sweep_was_q);

  // Write completion data only inside the slot of a request in flight
  assign wq_tag  = wq_push_addr[7:2];
  assign wq_word = wq_push_addr[1:0];

  a_cpl_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_push |-> ((tag_state[wq_tag] == TAG_WAIT) || (tag_state[wq_tag] == TAG_FENCE)))
  else $error("odr_cpl: completion data for tag %0d, which waits for none", wq_tag);
  c_cpl_slot_owner :
  cover property (@(posedge clk) disable iff (!rst_n) wq_push && (tag_state[wq_tag] == TAG_FENCE));

  a_cpl_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_push |-> ({1'b0, wq_word, 6'd0} < end_byte[wq_tag]))
  else $error("odr_cpl: word %0d of tag %0d lies past the request", wq_word, wq_tag);
  c_cpl_slot_range :
  cover property (@(posedge clk) disable iff (!rst_n) wq_push && (wq_word == 2'd3));

  // Fail the request of a completion that ended short
  // A completion of several beats was applied at its first beat, so its request still waits at its
  // generation or has ended by it, unless containment or a timeout came between.
  assign cut_owned = cut_sop ||
      ((tag_state[cut_idx] == TAG_WAIT) && (tag_gen[cut_idx] == cut_gen)) ||
      ((tag_state[cut_idx] == TAG_FENCE) && (tag_gen[cut_idx] == cut_gen + 1'b1));

  a_cpl_cut_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_end && cut_owned |=> tag_failed[$past(cut_idx)] || $past(release_pulse))
  else $error("odr_cpl: tag %0d not failed by a completion that ended short", $past(cut_idx));
  c_cpl_cut_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      cut_end && !cut_sop && (tag_state[cut_idx] == TAG_FENCE));
  c_cpl_cut_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      cut_end && !cut_sop && (tag_state[cut_idx] == TAG_WAIT));

  // Select only a ready head
  a_cpl_sel_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sel_valid && sel_ready) |-> head_ready[sel_id])
  else $error("odr_cpl: ID %0d selected with no ready segment", sel_id);
  c_cpl_sel_ready :
  cover property (@(posedge clk) disable iff (!rst_n) sel_valid && !sel_ready);

  // Answer every beat of a contained port with the error response of the mode
  assign fail_data = err_all_ones ? '1 : '0;
  assign fail_resp = err_all_ones ? AXI_OKAY : AXI_SLVERR;

  a_cpl_contain_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (contained && beat_valid) |-> ((beat_resp == fail_resp) && (beat_data == fail_data)))
  else $error("odr_cpl: beat with response %0d offered while contained", beat_resp);
  c_cpl_contain_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      contained && beat_valid && beat_ready && !beat_last && (queue_resp == AXI_OKAY) &&
      !err_all_ones);

  // Form a data beat only from a word that is queued or arriving from the RAM
  a_cpl_word_ready :
  assert property (@(posedge clk) disable iff (!rst_n) word_issue |-> (word_stored || word_arrive))
  else $error("odr_cpl: beat issued with no word read for it");
  c_cpl_word_ready :
  cover property (@(posedge clk) disable iff (!rst_n) word_issue && !word_stored);

  // Queue a word read ahead only while the word queue has room
  a_cpl_word_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_offer |-> word_room)
  else $error("odr_cpl: word read into a full word queue");
  c_cpl_word_room :
  cover property (@(posedge clk) disable iff (!rst_n) !word_room);

  // Read no word of the reassembly RAM that is taken from the write queue or staged for writing
  // The stage writes a taken word in the next cycle, so a read of it in either cycle would return
  // the old contents.
  a_cpl_read_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read |-> !(word_take && (word_take_addr == ram_read_addr)) &&
      !(stage_word && (stage_addr == ram_read_addr)))
  else $error("odr_cpl: RAM read of word %02x before its write", ram_read_addr);
  c_cpl_read_staged :
  cover property (@(posedge clk) disable iff (!rst_n) ram_read && word_take);

  // Hold a request until the transmit unit takes it
  a_cpl_npreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (npreq_valid && !npreq_ready && !contained) |=>
      (npreq_valid && $stable(
      npreq_tag
  ) && $stable(
      npreq_stamp
  ) && (npreq_reached || !$past(
      npreq_reached
  ))) || contained)
  else $error("odr_cpl: request with tag %02x withdrawn, restamped or unreached", $past(npreq_tag));
  c_cpl_npreq_hold :
  cover property (@(posedge clk) disable iff (!rst_n) npreq_valid && !npreq_ready);

  // Report idle only with no tag in use
  a_cpl_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_idle |-> $past(tags_used) == '0)
  else $error("odr_cpl: idle with tags in use");
  c_cpl_idle :
  cover property (@(posedge clk) disable iff (!rst_n) !cpl_idle ##1 cpl_idle);

  // Release only a drained tracker
  a_cpl_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n) release_pulse |-> (tags_used == '0))
  else $error("odr_cpl: release with %0d tags in use", tags_used);
  c_cpl_release_idle :
  cover property (@(posedge clk) disable iff (!rst_n) release_pulse);

  // An ended request through one fence is never held by it again while it waits on the other
  a_cpl_fence_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_waiting && !fence_pop && !contained && !release_pulse |=>
      (!$past(
      fence_wr_reached
  ) || fence_wr_reached) && (!$past(
      fence_msi_reached
  ) || fence_msi_reached))
  else $error("odr_cpl: ended request held by a fence after passing it");
  c_cpl_fence_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_waiting && fence_wr_reached && !fence_msi_reached ##1 fence_waiting && !fence_pop);

endmodule

bind odr_cpl odr_cpl_checker #(
    .SEQ_W(SEQ_W)
) u_cpl_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .contained        (ctl.contained),
    .release_pulse    (release_q),
    .cpl_idle         (ctl.cpl_idle),
    .tags_used        (tags_used),
    .tag_state        (state_q),
    .tag_gen          (gen_q),
    .tag_failed       (failed_q),
    .alloc            (alloc),
    .alloc_idx        (alloc_idx),
    .rd_free_valid    (rd_free_valid),
    .rd_free_idx      (rd_free_idx),
    .wd_go            (wd_go),
    .wd_idx           (wd_idx),
    .timeout_fire     (timeout_fire),
    .timeout_idx      (timeout_slot),
    .timeout_race     (u_hold.due_q && apply_valid && apply_end && (apply_idx == timeout_slot)),
    .scan_valid       (timeout_valid),
    .scan_idx         (scan2_idx_q),
    .look_start       (cplin.look_start),
    .look_waiting     (cplin.look_waiting),
    .look_tag         (cplin.look_tag),
    .judge_waiting    (judge_waiting),
    .fence_waiting    (u_fence.count != '0),
    .fence_wr_reached (u_fence.wr_reached),
    .fence_msi_reached(u_fence.msi_reached),
    .fence_pop        (fence_pop),
    .judge_tag        (u_check.h.tag),
    .apply_valid      (apply_valid),
    .apply_end        (apply_end),
    .late_valid       (late_valid),
    .cut_end          (u_check.cut_end),
    .cut_sop          (u_check.s2_q.sop),
    .cut_idx          (u_check.write_idx),
    .cut_gen          (u_check.cut_gen),
    .held             (u_intake.held_q),
    .wq_push          (u_check.wq_push_word),
    .wq_push_addr     (u_check.wq_push_addr),
    .sel_valid        (rd.sel_valid),
    .sel_ready        (rd.sel_ready),
    .sel_id           (rd.sel_id),
    .head_ready       (rd.head_ready),
    .err_all_ones     (glb_cfg.err_all_ones),
    .beat_valid       (rd.beat_valid),
    .beat_ready       (rd.beat_ready),
    .beat_last        (rd.beat_last),
    .beat_data        (rd.beat_data),
    .beat_resp        (rd.beat_resp),
    .queue_resp       (u_rdout.queue_resp),
    .word_issue       (u_rdout.issue && !u_rdout.gen_failed_q),
    .word_stored      (u_rdout.word_stored),
    .word_arrive      (u_rdout.read_wait_q),
    .word_offer       (u_rdout.u_word.in_valid),
    .word_room        (u_rdout.u_word.in_ready),
    .ram_read         (u_rdout.read_go),
    .ram_read_addr    ({u_rdout.load_tag_q, u_rdout.load_word_q}),
    .word_take        (wq_valid && wq_ready && wq_word),
    .word_take_addr   (wq_addr),
    .stage_word       (u_rdout.stage_word_q),
    .stage_addr       (u_rdout.stage_addr_q),
    .npreq_valid      (npreq.valid),
    .npreq_ready      (npreq.ready),
    .npreq_tag        (npreq.tag),
    .npreq_stamp      (npreq.stamp),
    .npreq_reached    (npreq.reached),
    .end_byte         (end_q),
    .tick_us          (tick_us),
    .timeout_us       (glb_cfg.cpl_timeout_us),
    .resting          (resting),
    .unjudged         (unjudged),
    .settled          (settled),
    .settled_slot     (settled_slot),
    .free_push        (u_intake.free_push),
    .free_push_idx    ({u_intake.sweep_idx_q, u_intake.free_end_idx, settled_slot})
);
