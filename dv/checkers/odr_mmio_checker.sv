// MMIO target checker

module odr_mmio_checker
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter int ID_QUEUE_DEPTH = 8,
    parameter int W_QUEUE_DEPTH = 16,
    parameter int MAX_OUTSTANDING = AXI_IDS * 4
) (
    input logic clk,
    input logic rst_n,

    // Host write channels
    input logic [ AXI_ID_W-1:0] awid,
    input logic [   ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [          2:0] awsize,
    input logic [          1:0] awburst,
    input logic [          3:0] awcache,
    input logic                 awvalid,
    input logic                 awready,
    input logic [   DATA_W-1:0] wdata,
    input logic [   STRB_W-1:0] wstrb,
    input logic                 wlast,
    input logic                 wvalid,
    input logic                 wready,
    input logic [ AXI_ID_W-1:0] bid,
    input logic [          1:0] bresp,
    input logic                 bvalid,
    input logic                 bready,
    input logic                 arvalid,
    input logic                 arready,

    // Beats to the port buffers
    input logic     [NUM_PORTS-1:0] wr_valid,
    input logic     [NUM_PORTS-1:0] wr_ready,
    input wr_beat_t [NUM_PORTS-1:0] wr_beat,

    input port_cfg_t port_cfg[NUM_PORTS],
    input glb_cfg_t  glb_cfg
);

  localparam int IDQ_PTR_W = $clog2(ID_QUEUE_DEPTH);
  localparam int WQ_PTR_W = $clog2(W_QUEUE_DEPTH);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [NUM_PORTS-1:0] wr_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign wr_fire = wr_valid & wr_ready;

  // Expected response and port of a write, decoded from the window settings
  function automatic logic [PORT_W+2:0] decode_write(
      input logic [ADDR_W-1:0] addr, input logic [1:0] burst, input logic [2:0] size);
    logic              hit;
    logic              forward;
    logic [PORT_W-1:0] port;
    hit     = 1'b0;
    forward = 1'b0;
    port    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int                size_log2;
      logic [ADDR_W-1:0] base;
      logic              mem_hit;
      logic              cfg_hit;

      size_log2 = (port_cfg[p].mem_size_log2 < 12) ? 12 : int'(port_cfg[p].mem_size_log2);
      base      = {port_cfg[p].mem_axi_base, 12'h000};
      mem_hit   = port_cfg[p].mem_en && ((addr >> size_log2) == (base >> size_log2));
      cfg_hit   = port_cfg[p].cfg_en && (addr[ADDR_W-1:20] == port_cfg[p].cfg_axi_base);
      if (!hit && (mem_hit || cfg_hit)) begin
        hit     = 1'b1;
        forward = mem_hit && (burst == AXI_BURST_INCR) && (size <= 3'd5);
        port    = PORT_W'(p);
      end
    end
    if (!hit) begin
      return {port, 1'b0, AXI_DECERR};
    end
    if (forward || glb_cfg.err_all_ones) begin
      return {port, forward, AXI_OKAY};
    end
    return {port, 1'b0, AXI_SLVERR};
  endfunction

  logic [PORT_W+2:0] aw_expect;
  assign aw_expect = decode_write(awaddr, awburst, awsize);

  // Expected responses per ID
  logic [          1:0] id_resp      [      AXI_IDS] [ID_QUEUE_DEPTH];
  logic [IDQ_PTR_W-1:0] id_wr_ptr    [      AXI_IDS];
  logic [IDQ_PTR_W-1:0] id_rd_ptr    [      AXI_IDS];
  logic [  IDQ_PTR_W:0] id_count     [      AXI_IDS];

  // Writes waiting for their W beats, in AW order
  logic                 wq_forward   [W_QUEUE_DEPTH];
  logic [   PORT_W-1:0] wq_port      [W_QUEUE_DEPTH];
  logic [AXI_LEN_W-1:0] wq_len       [W_QUEUE_DEPTH];
  logic [ WQ_PTR_W-1:0] wq_wr_ptr;
  logic [ WQ_PTR_W-1:0] wq_rd_ptr;
  logic [   WQ_PTR_W:0] wq_count;
  logic [AXI_LEN_W-1:0] w_beat;

  logic [         31:0] outstanding;
  logic [         31:0] port_beats   [    NUM_PORTS];
  logic                 head_forward;
  logic [   PORT_W-1:0] head_port;
  logic                 head_last;

  assign head_forward = wq_forward[wq_rd_ptr];
  assign head_port    = wq_port[wq_rd_ptr];
  assign head_last    = (w_beat == wq_len[wq_rd_ptr]);

  // Track AW, W, B and port beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < AXI_IDS; i++) begin
        id_wr_ptr[i] <= '0;
        id_rd_ptr[i] <= '0;
        id_count[i]  <= '0;
      end
      wq_wr_ptr   <= '0;
      wq_rd_ptr   <= '0;
      wq_count    <= '0;
      w_beat      <= '0;
      outstanding <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_beats[p] <= '0;
      end
    end else begin
      if (aw_fire) begin
        id_resp[awid][id_wr_ptr[awid]] <= aw_expect[1:0];
        id_wr_ptr[awid]                <= id_wr_ptr[awid] + 1'b1;
        wq_forward[wq_wr_ptr]          <= aw_expect[2];
        wq_port[wq_wr_ptr]             <= aw_expect[PORT_W+2:3];
        wq_len[wq_wr_ptr]              <= awlen;
        wq_wr_ptr                      <= wq_wr_ptr + 1'b1;
      end

      if (b_fire) begin
        id_rd_ptr[bid] <= id_rd_ptr[bid] + 1'b1;
      end

      for (int i = 0; i < AXI_IDS; i++) begin
        id_count[i] <= id_count[i] + (IDQ_PTR_W + 1)'(aw_fire && (awid == AXI_ID_W'(i))) -
            (IDQ_PTR_W + 1)'(b_fire && (bid == AXI_ID_W'(i)));
      end

      if (w_fire) begin
        w_beat <= head_last ? '0 : w_beat + 1'b1;
        if (head_last) begin
          wq_rd_ptr <= wq_rd_ptr + 1'b1;
        end
      end

      wq_count <= wq_count + (WQ_PTR_W + 1)'(aw_fire) - (WQ_PTR_W + 1)'(w_fire && head_last);
      outstanding <= outstanding + 32'(aw_fire) - 32'(b_fire);
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_beats[p] <= port_beats[p] +
            32'(w_fire && head_forward && (head_port == PORT_W'(p))) - 32'(wr_fire[p]);
      end
    end
  end

  // Host handshakes hold until taken
  a_mmio_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache}
  ))
  else $error("AW changed before awready");
  c_mmio_aw_stable :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);

  a_mmio_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("W changed before wready");
  c_mmio_w_stable :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready);

  a_mmio_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("B changed before bready");
  c_mmio_b_stable :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && !bready);

  // Port beats hold until taken, and every port moves on its own
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_mmio_wr_stable :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[p] && !wr_ready[p] |=>
        wr_valid[p] && $stable(
        wr_beat[p]
    ))
    else $error("port %0d beat changed before ready", p);
    c_mmio_wr_stable :
    cover property (@(posedge clk) disable iff (!rst_n) wr_valid[p] && !wr_ready[p]);

    // Count forwarded beats per port
    a_mmio_wr_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n) wr_fire[p] |-> port_beats[p] != 0)
    else $error("port %0d beat without a forwarded W beat", p);
    c_mmio_wr_forwarded :
    cover property (@(posedge clk) disable iff (!rst_n) wr_fire[p] && (port_beats[p] > 1));

    a_mmio_wr_room :
    assert property (@(posedge clk) disable iff (!rst_n) port_beats[p] <= OUT_DEPTH)
    else $error("port %0d has more than %0d beats in flight", p, OUT_DEPTH);
    c_mmio_wr_room :
    cover property (@(posedge clk) disable iff (!rst_n) port_beats[p] == OUT_DEPTH);

    // A stalled port does not hold a beat of another port
    c_mmio_wr_pass :
    cover property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] && !wr_ready[p] && ((wr_fire & ~(NUM_PORTS'(1) << p)) != '0));
  end

  // W follows its AW and ends on the counted beat
  a_mmio_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> wq_count != '0)
  else $error("W beat accepted before its AW");
  c_mmio_w_after_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && (wq_count > 1));

  a_mmio_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> wlast == head_last)
  else $error("WLAST does not match AWLEN");
  c_mmio_wlast :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && wlast && (w_beat != '0));

  // One B per accepted AW
  a_mmio_b_count :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> outstanding != 0)
  else $error("B without an outstanding AW");
  c_mmio_b_count :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && (outstanding > 16));

  a_mmio_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING)
  else $error("more than %0d writes outstanding", MAX_OUTSTANDING);
  c_mmio_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == AXI_IDS);

  // B order and code per ID
  a_mmio_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> (id_count[bid] != '0) && (bresp == id_resp[bid][id_rd_ptr[bid]]))
  else $error("B for ID %0d out of order or with the wrong response", bid);
  c_mmio_b_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_fire && (bresp != AXI_OKAY) && (id_count[bid] > 1));

  // Dropped writes send no port beat
  c_mmio_w_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !head_forward);

  // Read channels stay idle
  a_mmio_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !arready)
  else $error("read channel active");
  c_mmio_read_idle :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid);

endmodule

bind odr_mmio odr_mmio_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_odr_mmio_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .awid    (host.awid),
    .awaddr  (host.awaddr),
    .awlen   (host.awlen),
    .awsize  (host.awsize),
    .awburst (host.awburst),
    .awcache (host.awcache),
    .awvalid (host.awvalid),
    .awready (host.awready),
    .wdata   (host.wdata),
    .wstrb   (host.wstrb),
    .wlast   (host.wlast),
    .wvalid  (host.wvalid),
    .wready  (host.wready),
    .bid     (host.bid),
    .bresp   (host.bresp),
    .bvalid  (host.bvalid),
    .bready  (host.bready),
    .arvalid (host.arvalid),
    .arready (host.arready),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_beat (wr_beat),
    .port_cfg(port_cfg),
    .glb_cfg (glb_cfg)
);
