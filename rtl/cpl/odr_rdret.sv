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
  localparam int PTR_W = $clog2(READS_PER_ID);
  localparam int HELD_W = $clog2(READS_PER_ID + 1);
  // Cover the five cycles from selection to the port's beat queue, so that one ID can
  // return a beat every cycle
  localparam int STREAM_DEPTH = 8;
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
  order_t                  order_mem       [  AXI_IDS] [READS_PER_ID];
  logic    [    PTR_W-1:0] order_rd_q      [  AXI_IDS];
  logic    [    PTR_W-1:0] order_wr_q      [  AXI_IDS];
  logic    [   HELD_W-1:0] order_count_q   [  AXI_IDS];
  logic    [   HELD_W-1:0] held_q          [  AXI_IDS];
  logic                    order_push;
  logic                    r_done;
  logic    [  AXI_IDS-1:0] order_valid;
  logic    [  AXI_IDS-1:0] order_more;
  logic    [  AXI_IDS-1:0] order_pop;
  order_t                  order_head      [  AXI_IDS];
  order_t                  order_next      [  AXI_IDS];

  // Port heads gathered per ID
  logic    [  AXI_IDS-1:0] port_ready;
  logic    [  AXI_IDS-1:0] eligible_q;
  logic    [  AXI_IDS-1:0] blocked;
  logic    [  AXI_IDS-1:0] request;
  logic    [  AXI_IDS-1:0] grant;
  logic    [ AXI_ID_W-1:0] grant_id;

  // Selection register
  logic                    sel_valid_q;
  logic                    sel_chained_q;
  stream_t                 sel_q;
  stream_t                 grant_entry;
  logic                    sel_load;
  logic                    sel_head_ready;
  logic                    sel_fire;
  logic                    sel_drop;
  logic                    sel_port_ready;
  logic                    sel_rlast;
  logic                    sel_end;
  logic                    fired_q;
  logic    [ AXI_ID_W-1:0] fired_id_q;

  // Next segment of the selected ID
  logic                    chain_valid;
  logic                    chain_forward;
  stream_t                 chain_entry;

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
  logic                    r_out_last;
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

  // Hold the reads of each ID from AR to their last R beat
  assign order_push  = rdord.valid && rdord.ready;
  assign r_done      = host.rvalid && host.rready && host.rlast;
  assign rdord.ready = held_q[rdord.id] != HELD_W'(READS_PER_ID);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < AXI_IDS; i++) begin
        order_rd_q[i]    <= '0;
        order_wr_q[i]    <= '0;
        order_count_q[i] <= '0;
        held_q[i]        <= '0;
      end
    end else begin
      for (int i = 0; i < AXI_IDS; i++) begin
        logic push;
        logic done;

        push = order_push && (rdord.id == AXI_ID_W'(i));
        done = r_done && (host.rid == AXI_ID_W'(i));
        if (push) begin
          order_wr_q[i] <= order_wr_q[i] + 1'b1;
        end
        if (order_pop[i]) begin
          order_rd_q[i] <= order_rd_q[i] + 1'b1;
        end
        order_count_q[i] <= order_count_q[i] + HELD_W'(push) - HELD_W'(order_pop[i]);
        held_q[i] <= held_q[i] + HELD_W'(push) - HELD_W'(done);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_mem[rdord.id][order_wr_q[rdord.id]] <= '{
          local_resp: rdord.local_resp,
          port: rdord.port,
          len: rdord.len,
          resp: rdord.resp,
          ones: rdord.ones
      };
    end
  end

  // Show the two oldest reads of each ID
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      order_valid[i] = order_count_q[i] != '0;
      order_more[i]  = order_count_q[i] > HELD_W'(1);
      order_head[i]  = order_mem[i][order_rd_q[i]];
      order_next[i]  = order_mem[i][order_rd_q[i]+1'b1];
    end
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
        stream_in_ready && (!sel_chained_q || sel_head_ready);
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

  assign request = eligible_q & ~blocked;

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

  assign grant_entry = '{
          local_resp: order_head[grant_id].local_resp,
          port: order_head[grant_id].port,
          id: grant_id,
          len: order_head[grant_id].len,
          resp: order_head[grant_id].resp,
          ones: order_head[grant_id].ones
      };

  // Hold the chosen segment until its port takes it
  // A chained segment is loaded before its port shows it as the list head, so it waits for the
  // head flags, and another ID with a ready segment may take its place meanwhile.
  assign sel_port_ready = port_sel_ready[sel_q.port];
  assign sel_head_ready = port_head_valid[sel_q.id][sel_q.port] &&
      port_head_ready[sel_q.id][sel_q.port];
  assign sel_rlast = port_head_rlast[sel_q.id][sel_q.port];
  assign sel_fire = sel_valid_q && stream_in_ready &&
      (sel_q.local_resp || (sel_port_ready && (!sel_chained_q || sel_head_ready)));
  assign sel_drop = sel_valid_q && sel_chained_q && !sel_head_ready && (request != '0);
  assign sel_load = !sel_valid_q || sel_fire || sel_drop;
  assign sel_end = sel_q.local_resp || sel_rlast;

  // Chain the ID's next segment, of the same read or of the next one
  always_comb begin
    chain_valid   = sel_fire && (!sel_end || order_more[sel_q.id]);
    chain_forward = 1'b1;
    chain_entry   = sel_q;
    if (sel_end) begin
      chain_forward = !order_next[sel_q.id].local_resp;
      chain_entry = '{
          local_resp: order_next[sel_q.id].local_resp,
          port: order_next[sel_q.id].port,
          id: sel_q.id,
          len: order_next[sel_q.id].len,
          resp: order_next[sel_q.id].resp,
          ones: order_next[sel_q.id].ones
      };
    end
  end

  // Load another ID's ready segment ahead of the chain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q   <= 1'b0;
      sel_chained_q <= 1'b0;
      fired_q       <= 1'b0;
    end else begin
      if (sel_load) begin
        sel_valid_q   <= (grant != '0) || chain_valid;
        sel_chained_q <= (grant == '0) && chain_valid && chain_forward;
      end
      fired_q <= sel_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_load) begin
      sel_q <= ((grant != '0) || !chain_valid) ? grant_entry : chain_entry;
    end
    if (sel_fire) begin
      fired_id_q <= sel_q.id;
    end
  end

  // End a read's order entry once its last segment is selected
  always_comb begin
    order_pop = '0;
    if (sel_fire && sel_end) begin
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

  // Qualify RLAST with RVALID, so that it is known from reset on. The R slice is not reset.
  assign {host.rid, host.rdata, host.rresp, r_out_last} = r_out_data;
  assign host.rlast = host.rvalid && r_out_last;

  // verilator lint_on PINCONNECTEMPTY

endmodule
