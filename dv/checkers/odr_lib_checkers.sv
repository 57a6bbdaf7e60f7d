// Common library checkers

// One file holds the checkers of every library module, so module names differ from the file name
// verilator lint_off DECLFILENAME
module odr_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [CNT_W-1:0] count
);

  logic             push;
  logic             pop;
  logic [CNT_W-1:0] count_next;

  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign count_next = flush ? '0 : count + CNT_W'(push) - CNT_W'(pop);

  // Push only with room
  a_fifo_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == CNT_W'(DEPTH)) |-> !push)
  else $error("odr_fifo: push while full");
  c_fifo_no_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) (count == CNT_W'(DEPTH)) && in_valid);

  // Pop only with data
  a_fifo_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !pop)
  else $error("odr_fifo: pop while empty");
  c_fifo_no_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n) (count == '0) && out_ready);

  // Track occupancy
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(count_next))
  else $error("odr_fifo: count does not follow push and pop");
  c_fifo_count :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

  a_fifo_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("odr_fifo: count %0d above depth %0d", count, DEPTH);
  c_fifo_count_range :
  cover property (@(posedge clk) disable iff (!rst_n) count == CNT_W'(DEPTH));

endmodule

module odr_stamp_fifo_checker #(
    parameter int DEPTH = 2,
    parameter int SEQ_W = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic [SEQ_W-1:0] sent,
    input logic             in_valid,
    input logic             in_ready,
    input logic [SEQ_W-1:0] in_stamp,
    input logic             out_valid,
    input logic             out_ready,
    input logic [SEQ_W-1:0] out_stamp,
    input logic             out_reached
);

  localparam int SLOT_W = $clog2(DEPTH) + 1;
  localparam int SLOTS = 1 << SLOT_W;

  logic              push;
  logic              pop;
  logic [SLOT_W-1:0] in_slot;
  logic [SLOT_W-1:0] out_slot;
  logic [ SEQ_W-1:0] slot_stamp  [SLOTS];
  logic [ SLOTS-1:0] slot_seen;
  logic              head_behind;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  function automatic logic at_stamp(input logic [SEQ_W-1:0] stamp, input logic [SEQ_W-1:0] now);
    logic [SEQ_W-1:0] ahead;
    ahead = now - stamp;
    return !ahead[SEQ_W-1];
  endfunction

  // Follow every entry from its push, and note a cycle in which sent was at or past its stamp
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_slot   <= '0;
      out_slot  <= '0;
      slot_seen <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (push && (in_slot == SLOT_W'(i))) begin
          slot_stamp[i] <= in_stamp;
          slot_seen[i]  <= at_stamp(in_stamp, sent);
        end else if (at_stamp(slot_stamp[i], sent)) begin
          slot_seen[i] <= 1'b1;
        end
      end
      in_slot  <= in_slot + SLOT_W'(push);
      out_slot <= out_slot + SLOT_W'(pop);
    end
  end

  // Head whose stamp the compare alone reads as not reached
  assign head_behind = out_valid && !at_stamp(out_stamp, sent);

  // The head carries its own stamp, and its flag tells whether sent has reached that stamp in
  // any cycle from the push to the last one
  a_stamp_fifo_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_stamp == slot_stamp[out_slot])
  else $error("odr_stamp_fifo: head stamp %0d, pushed as %0d", out_stamp, slot_stamp[out_slot]);
  c_stamp_fifo_stamp :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready && (out_stamp != sent));

  a_stamp_fifo_reached :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_reached == slot_seen[out_slot])
  else $error("odr_stamp_fifo: reached flag %0b for stamp %0d", out_reached, out_stamp);
  c_stamp_fifo_reached :
  cover property (@(posedge clk) disable iff (!rst_n) head_behind && out_reached);

endmodule

module odr_skid_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic             stalled_q;
  logic [WIDTH-1:0] stalled_data_q;

  // Remember a stalled output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= out_valid && !out_ready;
    end
    stalled_data_q <= out_data;
  end

  // Hold the output until taken
  a_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stalled_q |-> out_valid && (out_data == stalled_data_q))
  else $error("odr_skid: output changed while not ready");
  c_skid_hold :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule

module odr_credit_checker
  import odr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         link_up,
    input logic         [FC_DATA_W-1:0] need_data,
    input logic                         ok,
    input logic                         consume,
    input credit_stat_t                 stat
);

  localparam logic [FC_HDR_W-1:0] HDR_HALF = FC_HDR_W'(1 << (FC_HDR_W - 1));
  localparam logic [FC_DATA_W-1:0] DATA_HALF = FC_DATA_W'(1 << (FC_DATA_W - 1));

  logic [ FC_HDR_W-1:0] hdr_gap;
  logic [FC_DATA_W-1:0] data_gap;
  logic                 expected_ok;

  // Apply the PCIe modular test to the reported limit and used counts, with no credit while
  // link_up is low
  assign hdr_gap = stat.hdr_limit - (stat.hdr_used + 1'b1);
  assign data_gap = stat.data_limit - (stat.data_used + need_data);
  assign expected_ok = stat.init && link_up && (stat.hdr_inf || (hdr_gap <= HDR_HALF))
      && (stat.data_inf || (data_gap <= DATA_HALF));

  // Consume only with credit
  a_credit_consume_ok :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> ok)
  else $error("odr_credit: consume without credit");
  c_credit_consume_ok :
  cover property (@(posedge clk) disable iff (!rst_n) consume);

  // Remaining credit agrees with limit and used
  a_credit_ok_model :
  assert property (@(posedge clk) disable iff (!rst_n) ok == expected_ok)
  else
    $error(
        "odr_credit: ok %0b with limit %0d/%0d, used %0d/%0d, need %0d",
        ok,
        stat.hdr_limit,
        stat.data_limit,
        stat.hdr_used,
        stat.data_used,
        need_data
    );
  c_credit_ok_model :
  cover property (@(posedge clk) disable iff (!rst_n) stat.init && !ok);

endmodule

module odr_rr_arb_checker #(
    parameter int N = 4,
    parameter int IDX_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx
);

  localparam int WAIT_W = $clog2(N + 1);

  logic [N-1:0][WAIT_W-1:0] waited;
  logic                     overdue;
  logic                     worst_wait;

  // Count grants to others while a requester waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          waited[i] <= '0;
        end else if (advance && (waited[i] < WAIT_W'(N))) begin
          waited[i] <= waited[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    overdue    = 1'b0;
    worst_wait = 1'b0;
    for (int i = 0; i < N; i++) begin
      overdue |= (waited[i] >= WAIT_W'(N));
      worst_wait |= req[i] && advance && grant[i] && (waited[i] == WAIT_W'(N - 1));
    end
  end

  // At most one grant
  a_arb_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("odr_rr_arb: grant %b is not one-hot", grant);
  c_arb_onehot :
  cover property (@(posedge clk) disable iff (!rst_n) advance && !$onehot0(req));

  // Grant only a requester
  a_arb_within_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("odr_rr_arb: grant %b outside request %b", grant, req);
  c_arb_within_req :
  cover property (@(posedge clk) disable iff (!rst_n) advance && (grant != '0));

  // Grant whenever anyone requests
  a_arb_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0))
  else $error("odr_rr_arb: request %b with no grant", req);
  c_arb_grant_any :
  cover property (@(posedge clk) disable iff (!rst_n) (req != '0) && !advance);

  // Index names the granted requester
  a_arb_index :
  assert property (@(posedge clk) disable iff (!rst_n) (grant != '0) |-> grant[grant_idx])
  else $error("odr_rr_arb: index %0d for grant %b", grant_idx, grant);
  c_arb_index :
  cover property (@(posedge clk) disable iff (!rst_n) (grant != '0) && (grant_idx != '0));

  // A waiting requester is granted within N grants
  a_arb_fair :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue)
  else $error("odr_rr_arb: a requester waited %0d grants", N);
  c_arb_fair :
  cover property (@(posedge clk) disable iff (!rst_n) worst_wait);

endmodule

module odr_dw_rotate_checker
  import odr_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [DW_IDX_W-1:0] shift,
    input logic [  DATA_W-1:0] cur,
    input logic                step,
    input logic                preload,
    input logic [  DATA_W-1:0] preload_data,
    input logic [  DATA_W-1:0] out
);

  logic [DW_PER_BEAT-1:0][31:0] cur_dw;
  logic [DW_PER_BEAT-1:0][31:0] carry_dw;
  logic [DW_PER_BEAT-1:0][31:0] out_dw;
  logic [DW_PER_BEAT-1:0]       dw_bad;

  assign cur_dw = cur;
  assign out_dw = out;

  // Track the carried beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_dw <= '0;
    end else if (preload) begin
      carry_dw <= preload_data;
    end else if (step) begin
      carry_dw <= cur;
    end
  end

  // Compare each output DW with its source lane
  always_comb begin
    for (int i = 0; i < DW_PER_BEAT; i++) begin
      if (i >= int'(shift)) begin
        dw_bad[i] = (out_dw[i] != cur_dw[i-int'(shift)]);
      end else begin
        dw_bad[i] = (out_dw[i] != carry_dw[DW_PER_BEAT+i-int'(shift)]);
      end
    end
  end

  // Take each DW from its input or carry lane
  a_rotate_dw :
  assert property (@(posedge clk) disable iff (!rst_n) dw_bad == '0)
  else $error("odr_dw_rotate: DWs %b wrong for shift %0d", dw_bad, shift);
  c_rotate_dw :
  cover property (@(posedge clk) disable iff (!rst_n) (shift != '0) && $past(step));

endmodule

bind odr_fifo odr_fifo_checker #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);

bind odr_stamp_fifo odr_fifo_checker #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);

bind odr_stamp_fifo odr_stamp_fifo_checker #(
    .DEPTH(DEPTH),
    .SEQ_W(SEQ_W)
) u_stamp_fifo_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .sent       (sent),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_stamp   (in_stamp),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_stamp  (out_stamp),
    .out_reached(out_reached)
);

bind odr_skid odr_skid_checker #(
    .WIDTH(WIDTH)
) u_skid_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind odr_credit odr_credit_checker u_credit_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .link_up  (link_up),
    .need_data(need_data),
    .ok       (ok),
    .consume  (consume),
    .stat     (stat)
);

bind odr_rr_arb odr_rr_arb_checker #(
    .N    (N),
    .IDX_W(IDX_W)
) u_rr_arb_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .advance  (advance),
    .grant    (grant),
    .grant_idx(grant_idx)
);

bind odr_dw_rotate odr_dw_rotate_checker u_dw_rotate_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .shift       (shift),
    .cur         (cur),
    .step        (step),
    .preload     (preload),
    .preload_data(preload_data),
    .out         (out)
);

// verilator lint_on DECLFILENAME
