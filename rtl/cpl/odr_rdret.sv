// Host read return

module odr_rdret
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic              clk,
    input logic              rst_n,
    // Error responses come with each order entry and each beat, so no setting is read here
    // verilator lint_off UNUSEDSIGNAL
    input glb_cfg_t          glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
          odr_axi_if.slave_r host,
          odr_rdord_if.snk   rdord,
          odr_rd_if.snk      rd     [NUM_PORTS]
);

  // FIFO occupancies are not needed because in_ready gives the room
  // verilator lint_off PINCONNECTEMPTY

  localparam int READS_PER_ID = 8;
  localparam int STREAM_DEPTH = 4;
  localparam int R_W = AXI_ID_W + DATA_W + 2 + 1;

  typedef struct packed {
    logic                 local_resp;
    logic [PORT_W-1:0]    port;
    logic [AXI_LEN_W-1:0] len;
    logic [1:0]           resp;
    logic                 ones;
  } order_t;

  typedef struct packed {
    logic                 local_resp;
    logic [PORT_W-1:0]    port;
    logic [AXI_ID_W-1:0]  id;
    logic [AXI_LEN_W-1:0] len;
    logic [1:0]           resp;
    logic                 ones;
  } stream_t;

  // Per-ID read order
  logic    [  AXI_IDS-1:0] order_in_ready;
  logic    [  AXI_IDS-1:0] order_valid;
  logic    [  AXI_IDS-1:0] order_pop;
  order_t                  order_head      [  AXI_IDS];

  // Port heads gathered per ID
  logic    [  AXI_IDS-1:0] port_ready;
  logic    [  AXI_IDS-1:0] eligible_q;
  logic    [  AXI_IDS-1:0] blocked;
  logic    [  AXI_IDS-1:0] request;
  logic    [  AXI_IDS-1:0] grant;
  logic    [ AXI_ID_W-1:0] grant_id;

  // Selection register
  logic                    sel_valid_q;
  stream_t                 sel_q;
  logic                    sel_load;
  logic                    sel_fire;
  logic                    sel_port_ready;
  logic                    sel_rlast;
  logic                    fired_q;
  logic    [ AXI_ID_W-1:0] fired_id_q;

  // Segment stream
  logic                    stream_in_ready;
  logic                    stream_valid;
  stream_t                 stream_head;
  logic                    stream_pop;
  logic    [AXI_LEN_W-1:0] local_beat_q;
  logic                    local_last;

  // R register
  logic                    r_in_valid;
  logic                    r_in_ready;
  logic    [      R_W-1:0] r_in_data;
  logic    [      R_W-1:0] r_out_data;
  logic    [NUM_PORTS-1:0] port_beat_valid;
  logic    [   DATA_W-1:0] port_beat_data  [NUM_PORTS];
  logic    [          1:0] port_beat_resp  [NUM_PORTS];
  logic    [NUM_PORTS-1:0] port_beat_last;
  logic    [NUM_PORTS-1:0] port_beat_rlast;
  logic    [NUM_PORTS-1:0] port_head_valid [  AXI_IDS];
  logic    [NUM_PORTS-1:0] port_head_ready [  AXI_IDS];
  logic    [NUM_PORTS-1:0] port_head_rlast [  AXI_IDS];
  logic    [NUM_PORTS-1:0] port_sel_ready;
  logic    [NUM_PORTS-1:0] port_beat_ready;

  // Keep the reads of each ID in AR order
  assign rdord.ready = order_in_ready[rdord.id];

  for (genvar i = 0; i < AXI_IDS; i++) begin : g_id
    odr_fifo #(
        .WIDTH($bits(order_t)),
        .DEPTH(READS_PER_ID)
    ) u_order (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (rdord.valid && (rdord.id == AXI_ID_W'(i))),
        .in_ready (order_in_ready[i]),
        .in_data  ({rdord.local_resp, rdord.port, rdord.len, rdord.resp, rdord.ones}),
        .out_valid(order_valid[i]),
        .out_ready(order_pop[i]),
        .out_data (order_head[i]),
        .count    ()
    );
  end

  // Gather the port signals
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_beat_valid[p] = rd[p].beat_valid;
    assign port_beat_data[p]  = rd[p].beat_data;
    assign port_beat_resp[p]  = rd[p].beat_resp;
    assign port_beat_last[p]  = rd[p].beat_last;
    assign port_beat_rlast[p] = rd[p].beat_rlast;
    assign port_sel_ready[p]  = rd[p].sel_ready;
    for (genvar i = 0; i < AXI_IDS; i++) begin : g_head
      assign port_head_valid[i][p] = rd[p].head_valid[i];
      assign port_head_ready[i][p] = rd[p].head_ready[i];
      assign port_head_rlast[i][p] = rd[p].head_rlast[i];
    end
    assign rd[p].sel_valid = sel_valid_q && !sel_q.local_resp && (sel_q.port == PORT_W'(p)) &&
        stream_in_ready;
    assign rd[p].sel_id = sel_q.id;
    assign port_beat_ready[p] = stream_valid && !stream_head.local_resp &&
        (stream_head.port == PORT_W'(p)) && r_in_ready;
    assign rd[p].beat_ready = port_beat_ready[p];
  end

  // Register which IDs have a head that can go
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      port_ready[i] = port_head_valid[i][order_head[i].port] &&
          port_head_ready[i][order_head[i].port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_q <= '0;
    end else begin
      for (int i = 0; i < AXI_IDS; i++) begin
        eligible_q[i] <= order_valid[i] && (order_head[i].local_resp || port_ready[i]);
      end
    end
  end

  // An ID stays out of arbitration until its pop shows in eligible_q
  always_comb begin
    blocked = '0;
    if (sel_valid_q) begin
      blocked[sel_q.id] = 1'b1;
    end
    if (fired_q) begin
      blocked[fired_id_q] = 1'b1;
    end
  end

  assign request  = eligible_q & ~blocked;
  assign sel_load = !sel_valid_q || sel_fire;

  odr_rr_arb #(
      .N(AXI_IDS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (request),
      .advance  (sel_load),
      .grant    (grant),
      .grant_idx(grant_id)
  );

  // Hold the chosen segment until its port takes it
  assign sel_port_ready = port_sel_ready[sel_q.port];
  assign sel_fire = sel_valid_q && stream_in_ready && (sel_q.local_resp || sel_port_ready);
  assign sel_rlast = port_head_rlast[sel_q.id][sel_q.port];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      fired_q     <= 1'b0;
    end else begin
      if (sel_load) begin
        sel_valid_q <= |grant;
      end
      fired_q <= sel_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_load) begin
      sel_q <= '{
          local_resp: order_head[grant_id].local_resp,
          port: order_head[grant_id].port,
          id: grant_id,
          len: order_head[grant_id].len,
          resp: order_head[grant_id].resp,
          ones: order_head[grant_id].ones
      };
    end
    if (sel_fire) begin
      fired_id_q <= sel_q.id;
    end
  end

  // End a read's order entry once its last segment is selected
  always_comb begin
    order_pop = '0;
    if (sel_fire && (sel_q.local_resp || sel_rlast)) begin
      order_pop[sel_q.id] = 1'b1;
    end
  end

  odr_fifo #(
      .WIDTH($bits(stream_t)),
      .DEPTH(STREAM_DEPTH)
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (sel_fire),
      .in_ready (stream_in_ready),
      .in_data  (sel_q),
      .out_valid(stream_valid),
      .out_ready(stream_pop),
      .out_data (stream_head),
      .count    ()
  );

  // Move beats of the oldest selected segment into the R register
  assign local_last = local_beat_q == stream_head.len;

  always_comb begin
    if (stream_head.local_resp) begin
      r_in_valid = stream_valid;
      r_in_data = {
        stream_head.id,
        stream_head.ones ? {DATA_W{1'b1}} : {DATA_W{1'b0}},
        stream_head.resp,
        local_last
      };
      stream_pop = stream_valid && r_in_ready && local_last;
    end else begin
      r_in_valid = stream_valid && port_beat_valid[stream_head.port];
      r_in_data = {
        stream_head.id,
        port_beat_data[stream_head.port],
        port_beat_resp[stream_head.port],
        port_beat_rlast[stream_head.port]
      };
      stream_pop = r_in_valid && r_in_ready && port_beat_last[stream_head.port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_beat_q <= '0;
    end else if (stream_valid && stream_head.local_resp && r_in_ready) begin
      local_beat_q <= local_last ? '0 : local_beat_q + 1'b1;
    end
  end

  odr_skid #(
      .WIDTH(R_W)
  ) u_r (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_in_valid),
      .in_ready (r_in_ready),
      .in_data  (r_in_data),
      .out_valid(host.rvalid),
      .out_ready(host.rready),
      .out_data (r_out_data)
  );

  assign {host.rid, host.rdata, host.rresp, host.rlast} = r_out_data;

  // verilator lint_on PINCONNECTEMPTY

endmodule
