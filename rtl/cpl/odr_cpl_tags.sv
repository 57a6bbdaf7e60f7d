// Completion tag table

module odr_cpl_tags
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           contained,
    // New request
    input  logic                           alloc,
    input  logic       [        TAG_W-1:0] alloc_idx,
    input  np_kind_e                       alloc_kind,
    input  logic       [     AXI_ID_W-1:0] alloc_id,
    input  logic       [HOST_B_SLOT_W-1:0] alloc_b_slot,
    input  rd_shape_t                      alloc_shape,
    input  logic       [              7:0] alloc_start,
    input  logic       [              8:0] alloc_end,
    input  logic       [              6:0] alloc_end_dw,
    // Checked completion
    input  logic                           apply_valid,
    input  logic       [        TAG_W-1:0] apply_slot,
    input  logic       [              7:0] apply_next,
    input  logic                           apply_end,
    input  logic                           apply_failed,
    input  logic                           late_valid,
    // Completion that ended short
    input  logic                           cut_valid,
    input  logic       [        TAG_W-1:0] cut_slot,
    input  logic       [    TAG_GEN_W-1:0] cut_gen,
    // Request sent, timed out or through its fence
    input  logic                           sent_hit,
    input  logic       [        TAG_W-1:0] sent_idx,
    input  logic                           timeout_fire,
    input  logic       [        TAG_W-1:0] timeout_idx,
    input  logic                           fence_pop,
    input  logic       [        TAG_W-1:0] fence_idx,
    // Tag returned by the read-out or by a write response
    input  logic                           read_free_valid,
    input  logic       [        TAG_W-1:0] read_free_slot,
    input  logic                           write_free_valid,
    input  logic       [        TAG_W-1:0] write_free_slot,
    // Table
    output tag_state_e                     state           [TAGS],
    output logic       [         TAGS-1:0] failed,
    output logic       [         TAGS-1:0] armed,
    output logic       [    TAG_GEN_W-1:0] gen             [TAGS],
    output np_kind_e                       kind            [TAGS],
    output logic       [     AXI_ID_W-1:0] id              [TAGS],
    output logic       [HOST_B_SLOT_W-1:0] b_slot          [TAGS],
    output rd_shape_t                      shape           [TAGS],
    output logic       [              7:0] next            [TAGS],
    output logic       [              8:0] end_byte        [TAGS],
    output logic       [              6:0] end_dw          [TAGS],
    // View of the completion checks in containment
    output logic       [         TAGS-1:0] trigger_wait,
    output np_kind_e                       check_kind      [TAGS]
);

  // Control part
  tag_state_e                     state_q        [TAGS];
  logic       [         TAGS-1:0] failed_q;
  logic       [         TAGS-1:0] armed_q;
  logic       [    TAG_GEN_W-1:0] gen_q          [TAGS];

  // Request part
  np_kind_e                       kind_q         [TAGS];
  logic       [     AXI_ID_W-1:0] id_q           [TAGS];
  logic       [HOST_B_SLOT_W-1:0] b_slot_q       [TAGS];
  rd_shape_t                      shape_q        [TAGS];
  logic       [              7:0] next_q         [TAGS];
  logic       [              8:0] end_q          [TAGS];
  logic       [              6:0] end_dw_q       [TAGS];

  // Checks part
  logic       [         TAGS-1:0] trigger_wait_q;
  np_kind_e                       check_kind_q   [TAGS];

  // Requests failed by a completion that ended short
  logic       [         TAGS-1:0] cut_wait;
  logic       [         TAGS-1:0] cut_fence;

  assign state        = state_q;
  assign failed       = failed_q;
  assign armed        = armed_q;
  assign gen          = gen_q;
  assign kind         = kind_q;
  assign id           = id_q;
  assign b_slot       = b_slot_q;
  assign shape        = shape_q;
  assign next         = next_q;
  assign end_byte     = end_q;
  assign end_dw       = end_dw_q;
  assign trigger_wait = trigger_wait_q;
  assign check_kind   = check_kind_q;

  // Match a short completion to its request, still waiting or ended by that completion
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      cut_wait[t]  = cut_valid && (cut_slot == TAG_W'(t)) && (gen_q[t] == cut_gen);
      cut_fence[t] = cut_valid && (cut_slot == TAG_W'(t)) && (gen_q[t] == cut_gen + 1'b1);
    end
  end

  // Update the state of every tag
  // The generation advances once per request, as it stops waiting, so a completion of one of the
  // three requests before it on the index never matches. A request made in containment is never
  // sent and leaves it alone.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        state_q[t] <= TAG_FREE;
        gen_q[t]   <= '0;
      end
      failed_q <= '0;
      armed_q  <= '0;
    end else if (flush) begin
      for (int t = 0; t < TAGS; t++) begin
        state_q[t] <= TAG_FREE;
      end
      failed_q <= '0;
      armed_q  <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        case (state_q[t])
          TAG_FREE: begin
            if (alloc && (alloc_idx == TAG_W'(t))) begin
              state_q[t]  <= contained ? TAG_READY : TAG_WAIT;
              failed_q[t] <= contained;
              armed_q[t]  <= 1'b0;
            end
          end
          TAG_WAIT: begin
            if (contained) begin
              state_q[t]  <= TAG_READY;
              failed_q[t] <= 1'b1;
              gen_q[t]    <= gen_q[t] + 1'b1;
            end else if (apply_valid && (apply_slot == TAG_W'(t)) && apply_end) begin
              state_q[t]  <= TAG_FENCE;
              failed_q[t] <= failed_q[t] || apply_failed;
              gen_q[t]    <= gen_q[t] + 1'b1;
            end else if (timeout_fire && (timeout_idx == TAG_W'(t))) begin
              state_q[t]  <= TAG_READY;
              failed_q[t] <= 1'b1;
              gen_q[t]    <= gen_q[t] + 1'b1;
            end else if (apply_valid && (apply_slot == TAG_W'(t))) begin
              failed_q[t] <= failed_q[t] || apply_failed;
            end else if (cut_wait[t]) begin
              failed_q[t] <= 1'b1;
            end
            if (sent_hit && (sent_idx == TAG_W'(t))) begin
              armed_q[t] <= 1'b1;
            end
          end
          TAG_FENCE: begin
            if (contained) begin
              state_q[t]  <= TAG_READY;
              failed_q[t] <= 1'b1;
            end else begin
              if (fence_pop && (fence_idx == TAG_W'(t))) begin
                state_q[t] <= TAG_READY;
              end
              if (cut_fence[t]) begin
                failed_q[t] <= 1'b1;
              end
            end
          end
          default: begin
            if ((read_free_valid && (read_free_slot == TAG_W'(t))) ||
                (write_free_valid && (write_free_slot == TAG_W'(t)))) begin
              state_q[t] <= TAG_FREE;
            end
          end
        endcase
      end
    end
  end

  // Keep which tags were waiting when containment came, less those ended since
  // A completion received before the trigger is judged against this view, because containment
  // fails every waiting tag at once.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      trigger_wait_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (contained) begin
          if (late_valid && apply_end && (apply_slot == TAG_W'(t))) begin
            trigger_wait_q[t] <= 1'b0;
          end
        end else begin
          trigger_wait_q[t] <= ((state_q[t] == TAG_WAIT) &&
              !(apply_valid && apply_end && (apply_slot == TAG_W'(t))) &&
              !(timeout_fire && (timeout_idx == TAG_W'(t)))) ||
              ((state_q[t] == TAG_FREE) && alloc && (alloc_idx == TAG_W'(t)));
        end
      end
    end
  end

  // Record the request with its tag
  // A request issued in containment fails at once and is never checked, so it leaves the fields
  // of the checks to the request that the tag held at the trigger.
  always_ff @(posedge clk) begin
    if (alloc) begin
      kind_q[alloc_idx]   <= alloc_kind;
      id_q[alloc_idx]     <= alloc_id;
      b_slot_q[alloc_idx] <= alloc_b_slot;
      shape_q[alloc_idx]  <= alloc_shape;
    end
    if (alloc && !contained) begin
      check_kind_q[alloc_idx] <= alloc_kind;
      end_q[alloc_idx]        <= alloc_end;
      end_dw_q[alloc_idx]     <= alloc_end_dw;
    end
    if (apply_valid || late_valid) begin
      next_q[apply_slot] <= apply_next;
    end
    if (alloc && !contained) begin
      next_q[alloc_idx] <= alloc_start;
    end
  end

endmodule
