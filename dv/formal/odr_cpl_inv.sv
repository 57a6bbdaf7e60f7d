// Tracker invariants that make the ownership proof inductive

module odr_cpl_inv
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS       = 8,
    parameter  int IDS        = 2,
    parameter  int SEL_DEPTH  = 2,
    parameter  int PARK_DEPTH = 4,
    parameter  int BEAT_DEPTH = 4,
    parameter  int WQ_DEPTH   = 4,
    localparam int TAG_W      = $clog2(TAGS),
    localparam int ID_W       = $clog2(IDS),
    localparam int FENCE_W    = TAG_W + 2 * UP_FENCE_W
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic contained,

    // Tag table and lists
    input tag_state_e               tag_state  [TAGS],
    input np_kind_e                 tag_kind   [TAGS],
    input logic      [AXI_ID_W-1:0] tag_id     [TAGS],
    input logic      [   TAG_W-1:0] tag_link   [TAGS],
    input logic      [ AXI_IDS-1:0] list_valid,
    input logic      [   TAG_W-1:0] list_head  [AXI_IDS],
    input logic      [   TAG_W-1:0] list_next  [AXI_IDS],
    input logic      [   TAG_W-1:0] list_tail  [AXI_IDS],
    input logic                     alloc,
    input logic      [   TAG_W-1:0] alloc_idx,
    input logic      [         1:0] alloc_kind,
    input logic      [AXI_ID_W-1:0] alloc_id,
    input logic                     sel_fire,
    input logic      [AXI_ID_W-1:0] sel_id,
    input logic                     release_q,
    input logic                     cpl_idle,

    // Free list and counts
    input logic [      TAG_W:0] fresh,
    input logic [      TAG_W:0] free_count,
    input logic [    TAG_W-1:0] free_rd_ptr,
    input logic [    TAG_W-1:0] free_mem    [TAGS],
    input logic [  TAG_IDX_W:0] tags_used,

    // Held tags and the completions taken for each tag and not yet judged
    input logic [     TAGS-1:0] held,
    input logic [     TAGS-1:0] unjudged,
    input logic [          3:0] taken       [TAGS],
    input logic [          1:0] mark,
    input logic [1:0][TAG_W-1:0] mark_slot,
    input logic                 settled,
    input logic [    TAG_W-1:0] settled_slot,

    // Rests, their starts and the sweep of held tags
    input logic [     TAGS-1:0] resting,
    input logic                 rest_fire,
    input logic [    TAG_W-1:0] rest_slot,
    input logic                 sweep,
    input logic [    TAG_W-1:0] sweep_idx,

    // Configuration write responses
    input logic             wd_valid,
    input logic [TAG_W-1:0] wd_idx,

    // Read-out stages
    input logic [$clog2(SEL_DEPTH+1)-1:0]  sel_count,
    input logic [$clog2(SEL_DEPTH)-1:0]    sel_rd_ptr,
    input logic [TAG_IDX_W-1:0]            sel_mem     [SEL_DEPTH],
    input logic                            load_valid,
    input logic [TAG_IDX_W-1:0]            load_tag,
    input logic [$clog2(PARK_DEPTH+1)-1:0] park_count,
    input logic [$clog2(PARK_DEPTH)-1:0]   park_rd_ptr,
    input logic [TAG_IDX_W-1:0]            park_tags   [PARK_DEPTH],
    input logic                            gen_valid,
    input logic [TAG_IDX_W-1:0]            gen_tag,
    input logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count,
    input logic [$clog2(BEAT_DEPTH)-1:0]   beat_rd_ptr,
    input logic [TAG_IDX_W+1:0]            beat_meta   [BEAT_DEPTH],

    // Ends on their way to the fence queue
    input logic                           packet,
    input logic                           cpl_take,
    input logic                           cpl_eop,
    input logic                           s1_valid,
    input logic                           s1_sop,
    input logic                           s1_eop,
    input logic                           s2_valid,
    input logic                           s2_sop,
    input logic                           s2_eop,
    input logic                           cur_end,
    input logic [TAG_IDX_W-1:0]           cur_idx,
    input logic [$clog2(WQ_DEPTH+1)-1:0]  wq_count,
    input logic [$clog2(WQ_DEPTH)-1:0]    wq_rd_ptr,
    input logic [TAG_IDX_W:0]             wq_meta     [WQ_DEPTH],
    input logic [$clog2(TAGS+1)-1:0]      fence_count,
    input logic [TAG_W-1:0]               fence_rd_ptr,
    input logic [FENCE_W-1:0]             fence_mem   [TAGS]
);

  localparam int CNT_W = TAG_W + 1;

  logic [     TAGS-1:0] listed_q;
  logic [    TAG_W-1:0] dist_q       [TAGS];
  logic [    CNT_W-1:0] list_count_q [IDS];
  logic                 mid_q;

  logic [     TAGS-1:0] bad_place;
  logic [     TAGS-1:0] bad_rest;
  logic                 bad_sweep;
  logic                 bad_idle;
  logic [     TAGS-1:0] bad_list;
  logic [     TAGS-1:0] bad_readout;
  logic [     TAGS-1:0] bad_fence;
  logic [      IDS-1:0] bad_head;
  logic                 bad_wide;
  logic                 mid_s2;
  logic                 mid_s1;
  logic [    CNT_W-1:0] busy;
  logic [     TAGS-1:0] bad_taken;
  logic                 bad_mark;

  // Take a completion only for a waiting tag, so a mark in flight names a tag that is not free
  always_comb begin
    bad_mark = 1'b0;
    for (int pos = 0; pos < 2; pos++) begin
      if (mark[pos] && (tag_state[mark_slot[pos]] == TAG_FREE)) begin
        bad_mark = 1'b1;
      end
    end
  end

  // Follow list membership and position
  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      listed_q <= '0;
      for (int id = 0; id < IDS; id++) begin
        list_count_q[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        logic append;
        logic pop;
        append = alloc && (alloc_kind != 2'(NP_CFGWR)) && (alloc_id == AXI_ID_W'(id));
        pop = sel_fire && (sel_id == AXI_ID_W'(id));
        list_count_q[id] <= list_count_q[id] + CNT_W'(append) - CNT_W'(pop);
        for (int tag = 0; tag < TAGS; tag++) begin
          if (listed_q[tag] && (tag_id[tag] == AXI_ID_W'(id)) && pop) begin
            dist_q[tag] <= dist_q[tag] - 1'b1;
            if (dist_q[tag] == '0) begin
              listed_q[tag] <= 1'b0;
            end
          end
        end
        if (append) begin
          listed_q[alloc_idx] <= 1'b1;
          dist_q[alloc_idx]   <= TAG_W'(list_count_q[id] - CNT_W'(pop));
        end
      end
    end
  end

  // Note a completion whose later beats are still to be checked
  // The release flush empties both check stages, so the next beat to reach them is the first one
  // taken after the flush, framed as the stream is then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_q <= 1'b0;
    end else if (release_q) begin
      mid_q <= cpl_take ? !cpl_eop : packet;
    end else if (s2_valid) begin
      mid_q <= !s2_eop;
    end
  end

  // Follow completion framing through the two check stages
  assign mid_s2 = s2_valid ? !s2_eop : mid_q;
  assign mid_s1 = s1_valid ? !s1_eop : mid_s2;

  // Judge every tag
  always_comb begin
    busy = '0;
    bad_idle = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      logic [3:0] places;
      logic [3:0] holders;
      logic [3:0] ends;
      logic ready;

      // A drained tracker has every tag free in the table
      bad_idle = bad_idle || (cpl_idle && (tag_state[tag] != TAG_FREE));

      busy = busy + CNT_W'(tag_state[tag] != TAG_FREE) + CNT_W'(held[tag] &&
          (unjudged[tag] || (settled && (settled_slot == TAG_W'(tag)))));
      ready = (tag_state[tag] == TAG_READY);

      // Place among fresh, free and outstanding
      // A held tag is free in the table and in none of the other places
      places = 4'(tag_state[tag] != TAG_FREE) + 4'(32'(tag) >= 32'(fresh)) + 4'(held[tag]);
      bad_taken[tag] = 1'b0;

      // Start a rest only on a tag that has stopped waiting, and keep a resting tag off the list
      // and out of the fresh indices
      bad_rest[tag] = (resting[tag] &&
          ((tag_state[tag] == TAG_WAIT) || (tag_state[tag] == TAG_FENCE) ||
           (32'(tag) >= 32'(fresh)))) ||
          (rest_fire && (rest_slot == TAG_W'(tag)) && (tag_state[tag] != TAG_READY));
      for (int entry = 0; entry < TAGS; entry++) begin
        logic [TAG_W-1:0] offset;
        offset = TAG_W'(entry) - free_rd_ptr;
        if ((CNT_W'(offset) < free_count) && (free_mem[entry] == TAG_W'(tag))) begin
          places = places + 1'b1;
          bad_taken[tag] = taken[tag] != '0;
          bad_rest[tag] = bad_rest[tag] || resting[tag];
        end
      end
      bad_place[tag] = (places != 4'd1) || (held[tag] && (tag_state[tag] != TAG_FREE)) ||
          ((tag_state[tag] != TAG_FREE) &&
          ((tag_kind[tag] == np_kind_e'(2'd3)) || (32'(tag_id[tag]) >= IDS)));

      // A tag that is fresh or free has no completion taken for it
      if (32'(tag) >= 32'(fresh)) begin
        bad_taken[tag] = taken[tag] != '0;
      end

      // Hold a listed tag in its list only
      bad_list[tag] = 1'b0;
      if (listed_q[tag]) begin
        logic [ID_W-1:0] id;
        id = ID_W'(tag_id[tag]);
        bad_list[tag] = (tag_state[tag] == TAG_FREE) || (tag_kind[tag] == NP_CFGWR) ||
            (32'(tag_id[tag]) >= IDS) || (CNT_W'(dist_q[tag]) >= list_count_q[id]);
        if (list_tail[id] != TAG_W'(tag)) begin
          if (!listed_q[tag_link[tag]] || (tag_id[tag_link[tag]] != tag_id[tag]) ||
              (dist_q[tag_link[tag]] != dist_q[tag] + 1'b1)) begin
            bad_list[tag] = 1'b1;
          end
        end
      end

      // Hold a tag in read-out at one stage and only once it is ready
      holders = 4'(load_valid && (load_tag == TAG_IDX_W'(tag))) +
          4'(gen_valid && (gen_tag == TAG_IDX_W'(tag))) +
          4'(wd_valid && (wd_idx == TAG_W'(tag)));
      for (int entry = 0; entry < SEL_DEPTH; entry++) begin
        logic [$clog2(SEL_DEPTH)-1:0] offset;
        offset = $clog2(SEL_DEPTH)'(entry) - sel_rd_ptr;
        if ((32'(offset) < 32'(sel_count)) && (sel_mem[entry] == TAG_IDX_W'(tag))) begin
          holders = holders + 1'b1;
        end
      end
      for (int entry = 0; entry < PARK_DEPTH; entry++) begin
        logic [$clog2(PARK_DEPTH)-1:0] offset;
        offset = $clog2(PARK_DEPTH)'(entry) - park_rd_ptr;
        if ((32'(offset) < 32'(park_count)) && (park_tags[entry] == TAG_IDX_W'(tag))) begin
          holders = holders + 1'b1;
        end
      end
      for (int entry = 0; entry < BEAT_DEPTH; entry++) begin
        logic [$clog2(BEAT_DEPTH)-1:0] offset;
        offset = $clog2(BEAT_DEPTH)'(entry) - beat_rd_ptr;
        if ((32'(offset) < 32'(beat_count)) && beat_meta[entry][TAG_IDX_W+1] &&
            (beat_meta[entry][TAG_IDX_W-1:0] == TAG_IDX_W'(tag))) begin
          holders = holders + 1'b1;
        end
      end
      bad_readout[tag] = (holders > 4'd1) || ((holders == 4'd1) && (!ready || listed_q[tag])) ||
          (wd_valid && (wd_idx == TAG_W'(tag)) && (tag_kind[tag] != NP_CFGWR)) ||
          ((holders == 4'd1) && !(wd_valid && (wd_idx == TAG_W'(tag))) &&
           (tag_kind[tag] == NP_CFGWR));

      // Hold one end on its way to the fence for every tag at its fence
      ends = 4'(mid_q && cur_end && (cur_idx == TAG_IDX_W'(tag)));
      for (int entry = 0; entry < WQ_DEPTH; entry++) begin
        logic [$clog2(WQ_DEPTH)-1:0] offset;
        offset = $clog2(WQ_DEPTH)'(entry) - wq_rd_ptr;
        if ((32'(offset) < 32'(wq_count)) && wq_meta[entry][TAG_IDX_W] &&
            (wq_meta[entry][TAG_IDX_W-1:0] == TAG_IDX_W'(tag))) begin
          ends = ends + 1'b1;
        end
      end
      for (int entry = 0; entry < TAGS; entry++) begin
        logic [TAG_W-1:0] offset;
        offset = TAG_W'(entry) - fence_rd_ptr;
        if ((32'(offset) < 32'(fence_count)) &&
            (fence_mem[entry][2*UP_FENCE_W+:TAG_W] == TAG_W'(tag))) begin
          ends = ends + 1'b1;
        end
      end
      bad_fence[tag] = !contained && !release_q && (ends != 4'(tag_state[tag] == TAG_FENCE));
    end

    // Keep read-out tags inside the table
    bad_wide = (load_valid && (32'(load_tag) >= TAGS)) || (gen_valid && (32'(gen_tag) >= TAGS)) ||
        (mid_q && cur_end && (32'(cur_idx) >= TAGS));
    for (int entry = 0; entry < SEL_DEPTH; entry++) begin
      logic [$clog2(SEL_DEPTH)-1:0] offset;
      offset = $clog2(SEL_DEPTH)'(entry) - sel_rd_ptr;
      if ((32'(offset) < 32'(sel_count)) && (32'(sel_mem[entry]) >= TAGS)) begin
        bad_wide = 1'b1;
      end
    end
    for (int entry = 0; entry < PARK_DEPTH; entry++) begin
      logic [$clog2(PARK_DEPTH)-1:0] offset;
      offset = $clog2(PARK_DEPTH)'(entry) - park_rd_ptr;
      if ((32'(offset) < 32'(park_count)) && (32'(park_tags[entry]) >= TAGS)) begin
        bad_wide = 1'b1;
      end
    end
    for (int entry = 0; entry < BEAT_DEPTH; entry++) begin
      logic [$clog2(BEAT_DEPTH)-1:0] offset;
      offset = $clog2(BEAT_DEPTH)'(entry) - beat_rd_ptr;
      if ((32'(offset) < 32'(beat_count)) && (32'(beat_meta[entry][TAG_IDX_W-1:0]) >= TAGS)) begin
        bad_wide = 1'b1;
      end
    end
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      logic [$clog2(WQ_DEPTH)-1:0] offset;
      offset = $clog2(WQ_DEPTH)'(entry) - wq_rd_ptr;
      if ((32'(offset) < 32'(wq_count)) && wq_meta[entry][TAG_IDX_W] &&
          (32'(wq_meta[entry][TAG_IDX_W-1:0]) >= TAGS)) begin
        bad_wide = 1'b1;
      end
    end

    // Sweep only a held tag that neither rests nor waits for a judgement or a settle
    bad_sweep = sweep && held[sweep_idx] && (resting[sweep_idx] || unjudged[sweep_idx] ||
        (settled && (settled_slot == sweep_idx)));

    for (int id = 0; id < IDS; id++) begin
      bad_head[id] = (list_valid[id] != (list_count_q[id] != '0)) ||
          (list_valid[id] && (!listed_q[list_head[id]] || (dist_q[list_head[id]] != '0) ||
                              !listed_q[list_tail[id]] ||
                              (CNT_W'(dist_q[list_tail[id]]) != list_count_q[id] - 1'b1) ||
                              (tag_id[list_head[id]] != AXI_ID_W'(id)) ||
                              (tag_id[list_tail[id]] != AXI_ID_W'(id)))) ||
          ((list_count_q[id] > CNT_W'(1)) && (list_next[id] != tag_link[list_head[id]]));
    end
  end

  // Check the invariants
  always_comb begin
    if (rst_n && !init) begin
      a_cpl_inv_place : assert (bad_place == '0);
      a_cpl_inv_rest : assert (bad_rest == '0);
      a_cpl_inv_sweep : assert (!bad_sweep);
      a_cpl_inv_idle : assert (!bad_idle);
      a_cpl_inv_taken : assert (bad_taken == '0);
      a_cpl_inv_mark : assert (!bad_mark);
      a_cpl_inv_settled : assert (!settled || (taken[settled_slot] == '0));
      a_cpl_inv_used : assert (32'(tags_used) == 32'(busy));
      a_cpl_inv_fresh : assert (32'(fresh) <= TAGS);
      a_cpl_inv_list : assert (bad_list == '0);
      a_cpl_inv_head : assert (bad_head == '0);
      a_cpl_inv_readout : assert (bad_readout == '0);
      a_cpl_inv_fence : assert (bad_fence == '0);
      a_cpl_inv_frame : assert (release_q || ((!s2_valid || (s2_sop == !mid_q)) &&
          (!s1_valid || (s1_sop == !mid_s2)) && (packet == mid_s1)));
      a_cpl_inv_wide : assert (!bad_wide);
    end
  end

endmodule

bind odr_cpl_free odr_fifo_inv #(
    .DEPTH(TAGS)
) u_fifo_inv (
    .clk   (clk),
    .rst_n (rst_n),
    .wr_ptr(wr_ptr),
    .rd_ptr(rd_ptr),
    .count (count)
);
