// Read return checker

module odr_rdret_checker
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int PORT_W = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ord_valid,
    input logic                 ord_ready,
    input logic [ AXI_ID_W-1:0] ord_id,
    input logic                 ord_local,
    input logic [AXI_LEN_W-1:0] ord_len,
    input logic [          1:0] ord_resp,
    input logic                 rvalid,
    input logic                 rready,
    input logic [ AXI_ID_W-1:0] rid,
    input logic [   DATA_W-1:0] rdata,
    input logic [          1:0] rresp,
    input logic                 rlast,
    input logic [NUM_PORTS-1:0] beat_ready,
    input logic                 sel_fire,
    input logic                 sel_local,
    input logic                 sel_chained,
    input logic                 sel_head_ready
);

  localparam int READS_PER_ID = 8;
  localparam int TRACK = 32;
  localparam int TRACK_W = $clog2(TRACK);

  // Reads of each ID in AR order, as seen on rdord
  logic                       entry_local[AXI_IDS] [TRACK];
  logic [      AXI_LEN_W-1:0] entry_len  [AXI_IDS] [TRACK];
  logic [                1:0] entry_resp [AXI_IDS] [TRACK];
  logic [        TRACK_W-1:0] head_q     [AXI_IDS];
  logic [        TRACK_W-1:0] tail_q     [AXI_IDS];
  logic [          TRACK_W:0] count_q    [AXI_IDS];
  logic [      AXI_LEN_W-1:0] beat_q     [AXI_IDS];
  logic                       order_push;
  logic                       r_fire;
  logic                       head_local;
  logic [      AXI_LEN_W-1:0] head_len;
  logic [                1:0] head_resp;
  logic                       stalled_q;
  logic [AXI_ID_W+DATA_W+2:0] r_q;
  logic                       done_q;
  logic [       AXI_ID_W-1:0] done_id_q;

  assign order_push = ord_valid && ord_ready;
  assign r_fire     = rvalid && rready;
  assign head_local = entry_local[rid][head_q[rid]];
  assign head_len   = entry_len[rid][head_q[rid]];
  assign head_resp  = entry_resp[rid][head_q[rid]];

  // Follow every ID's outstanding reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < AXI_IDS; i++) begin
        head_q[i]  <= '0;
        tail_q[i]  <= '0;
        count_q[i] <= '0;
        beat_q[i]  <= '0;
      end
    end else begin
      if (order_push) begin
        tail_q[ord_id] <= tail_q[ord_id] + 1'b1;
      end
      if (r_fire) begin
        beat_q[rid] <= rlast ? '0 : beat_q[rid] + 1'b1;
        if (rlast) begin
          head_q[rid] <= head_q[rid] + 1'b1;
        end
      end
      for (int i = 0; i < AXI_IDS; i++) begin
        count_q[i] <= count_q[i] + (TRACK_W + 1)'(order_push && (ord_id == AXI_ID_W'(i))) -
            (TRACK_W + 1)'(r_fire && rlast && (rid == AXI_ID_W'(i)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_push) begin
      entry_local[ord_id][tail_q[ord_id]] <= ord_local;
      entry_len[ord_id][tail_q[ord_id]]   <= ord_len;
      entry_resp[ord_id][tail_q[ord_id]]  <= ord_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      stalled_q <= rvalid && !rready;
      done_q    <= r_fire && rlast;
    end
    r_q       <= {rid, rdata, rresp, rlast};
    done_id_q <= rid;
  end

  // Hold at most 8 reads of an ID from AR to their last R beat
  a_rdret_order_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push |-> (count_q[ord_id] < (TRACK_W + 1)'(READS_PER_ID)))
  else $error("odr_rdret: read of ID %0d taken with %0d outstanding", ord_id, count_q[ord_id]);
  c_rdret_order_limit :
  cover property (@(posedge clk) disable iff (!rst_n) ord_valid && !ord_ready);

  // Hand a port only the ready head of the ID's list, chained or not
  a_rdret_sel_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (sel_fire && !sel_local) |-> sel_head_ready)
  else $error("odr_rdret: segment selected before its head was ready");
  c_rdret_sel_ready :
  cover property (@(posedge clk) disable iff (!rst_n) sel_fire && !sel_local && sel_chained);

  // Return beats only for an outstanding read of the ID
  a_rdret_order_owned :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> (count_q[rid] != '0))
  else $error("odr_rdret: R beat for ID %0d with no read outstanding", rid);
  c_rdret_order_owned :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && (count_q[rid] > 1));
  c_rdret_order_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && done_q && (rid == done_id_q));

  // Answer a local read with its own length and response, in AR order
  a_rdret_local_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_fire && head_local) |-> (rlast == (beat_q[rid] == head_len)))
  else $error("odr_rdret: local read of ID %0d ends at beat %0d", rid, beat_q[rid]);
  c_rdret_local_last :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && head_local && (head_len != '0));

  a_rdret_local_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_fire && head_local) |-> (rresp == head_resp))
  else $error("odr_rdret: local read of ID %0d answered with %0d", rid, rresp);
  c_rdret_local_resp :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && !head_local && (count_q[rid] > 1));

  // Keep R stable while it waits
  a_rdret_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stalled_q |-> (rvalid && ({rid, rdata, rresp, rlast} == r_q)))
  else $error("odr_rdret: R changed while waiting for RREADY");
  c_rdret_r_hold :
  cover property (@(posedge clk) disable iff (!rst_n) stalled_q && rready);

  // Take beats from one port at a time
  a_rdret_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(beat_ready))
  else $error("odr_rdret: beats taken from ports %b at once", beat_ready);
  c_rdret_one_port :
  cover property (@(posedge clk) disable iff (!rst_n) beat_ready != '0);

endmodule

bind odr_rdret odr_rdret_checker #(
    .NUM_PORTS(NUM_PORTS),
    .PORT_W   (PORT_W)
) u_rdret_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ord_valid     (rdord.valid),
    .ord_ready     (rdord.ready),
    .ord_id        (rdord.id),
    .ord_local     (rdord.local_resp),
    .ord_len       (rdord.len),
    .ord_resp      (rdord.resp),
    .rvalid        (host.rvalid),
    .rready        (host.rready),
    .rid           (host.rid),
    .rdata         (host.rdata),
    .rresp         (host.rresp),
    .rlast         (host.rlast),
    .beat_ready    (port_beat_ready),
    .sel_fire      (sel_fire),
    .sel_local     (sel_q.local_resp),
    .sel_chained   (sel_chained_q),
    .sel_head_ready(port_head_valid[sel_q.id][sel_q.port] && port_head_ready[sel_q.id][sel_q.port])
);
