// Host MMIO target

module odr_mmio
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic            clk,
    input logic            rst_n,
          odr_axi_if.slave_wa host,
          odr_wr_if.src    wr      [NUM_PORTS],
          odr_np_if.src    np      [NUM_PORTS],
          odr_rdord_if.src rdord,
    input port_cfg_t       port_cfg[NUM_PORTS],
    input glb_cfg_t        glb_cfg
);

  // Response slot allocation
  logic                                      alloc_valid;
  logic     [    AXI_ID_W-1:0]               alloc_id;
  logic     [     AXI_IDS-1:0]               alloc_full;
  logic     [     AXI_IDS-1:0][B_SLOT_W-1:0] alloc_slot;

  // Decoded response
  logic                                      resp_valid;
  logic     [    AXI_ID_W-1:0]               resp_id;
  logic     [    B_SLOT_W-1:0]               resp_slot;
  logic     [             1:0]               resp_code;
  logic                                      resp_barrier;
  logic     [      PORT_W-1:0]               resp_port;

  // Command queue head
  logic                                      cmd_valid;
  logic                                      cmd_ready;
  logic                                      cmd_forward;
  logic     [      PORT_W-1:0]               cmd_port;
  logic     [      PAGE_W-1:0]               cmd_page;
  logic     [  PAGE_OFF_W-1:0]               cmd_offset;
  logic     [             2:0]               cmd_size;
  logic     [   AXI_LEN_W-1:0]               cmd_len;
  logic                                      cmd_combine;
  logic                                      cmd_barrier;
  logic     [    AXI_ID_W-1:0]               cmd_id;
  logic     [    B_SLOT_W-1:0]               cmd_slot;
  logic                                      cmd_db_hit;
  logic     [   DB_PAGE_W-1:0]               cmd_db_page;
  logic     [  DB_LIMIT_W-1:0]               cmd_db_limit;
  logic     [DB_SHIFT_MAX-1:0]               cmd_db_align;
  logic     [  DB_SHIFT_W-1:0]               cmd_db_shift;

  // Beats to the port buffers
  logic     [   NUM_PORTS-1:0]               wr_valid;
  logic     [   NUM_PORTS-1:0]               wr_ready;
  wr_beat_t [   NUM_PORTS-1:0]               wr_beat;
  logic     [   NUM_PORTS-1:0]               wr_barrier_done;

  // Write completion
  logic     [   NUM_PORTS-1:0]               fwd_done_valid;
  logic     [   NUM_PORTS-1:0][AXI_ID_W-1:0] fwd_done_id;
  logic     [   NUM_PORTS-1:0][B_SLOT_W-1:0] fwd_done_slot;
  logic                                      drop_done_valid;
  logic     [    AXI_ID_W-1:0]               drop_done_id;
  logic     [    B_SLOT_W-1:0]               drop_done_slot;

  odr_mmio_decode #(
      .NUM_PORTS(NUM_PORTS)
  ) u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_cfg    (port_cfg),
      .glb_cfg     (glb_cfg),
      .aw_id       (host.awid),
      .aw_addr     (host.awaddr),
      .aw_len      (host.awlen),
      .aw_size     (host.awsize),
      .aw_burst    (host.awburst),
      .aw_cache    (host.awcache),
      .aw_valid    (host.awvalid),
      .aw_ready    (host.awready),
      .alloc_valid (alloc_valid),
      .alloc_id    (alloc_id),
      .alloc_full  (alloc_full),
      .alloc_slot  (alloc_slot),
      .resp_valid  (resp_valid),
      .resp_id     (resp_id),
      .resp_slot   (resp_slot),
      .resp_code   (resp_code),
      .resp_barrier(resp_barrier),
      .resp_port   (resp_port),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd_forward (cmd_forward),
      .cmd_port    (cmd_port),
      .cmd_page    (cmd_page),
      .cmd_offset  (cmd_offset),
      .cmd_size    (cmd_size),
      .cmd_len     (cmd_len),
      .cmd_combine (cmd_combine),
      .cmd_barrier (cmd_barrier),
      .cmd_id      (cmd_id),
      .cmd_slot    (cmd_slot),
      .cmd_db_hit  (cmd_db_hit),
      .cmd_db_page (cmd_db_page),
      .cmd_db_limit(cmd_db_limit),
      .cmd_db_align(cmd_db_align),
      .cmd_db_shift(cmd_db_shift)
  );

  odr_mmio_wpath #(
      .NUM_PORTS(NUM_PORTS)
  ) u_wpath (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_forward    (cmd_forward),
      .cmd_port       (cmd_port),
      .cmd_page       (cmd_page),
      .cmd_offset     (cmd_offset),
      .cmd_size       (cmd_size),
      .cmd_len        (cmd_len),
      .cmd_combine    (cmd_combine),
      .cmd_barrier    (cmd_barrier),
      .cmd_id         (cmd_id),
      .cmd_slot       (cmd_slot),
      .cmd_db_hit     (cmd_db_hit),
      .cmd_db_page    (cmd_db_page),
      .cmd_db_limit   (cmd_db_limit),
      .cmd_db_align   (cmd_db_align),
      .cmd_db_shift   (cmd_db_shift),
      .w_data         (host.wdata),
      .w_strb         (host.wstrb),
      .w_valid        (host.wvalid),
      .w_ready        (host.wready),
      .out_valid      (wr_valid),
      .out_ready      (wr_ready),
      .out_beat       (wr_beat),
      .fwd_done_valid (fwd_done_valid),
      .fwd_done_id    (fwd_done_id),
      .fwd_done_slot  (fwd_done_slot),
      .drop_done_valid(drop_done_valid),
      .drop_done_id   (drop_done_id),
      .drop_done_slot (drop_done_slot)
  );

  odr_mmio_bresp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_bresp (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (alloc_valid),
      .alloc_id       (alloc_id),
      .alloc_full     (alloc_full),
      .alloc_slot     (alloc_slot),
      .resp_valid     (resp_valid),
      .resp_id        (resp_id),
      .resp_slot      (resp_slot),
      .resp_code      (resp_code),
      .resp_barrier   (resp_barrier),
      .resp_port      (resp_port),
      .fwd_done_valid (fwd_done_valid),
      .fwd_done_id    (fwd_done_id),
      .fwd_done_slot  (fwd_done_slot),
      .drop_done_valid(drop_done_valid),
      .drop_done_id   (drop_done_id),
      .drop_done_slot (drop_done_slot),
      .barrier_done   (wr_barrier_done),
      .b_valid        (host.bvalid),
      .b_ready        (host.bready),
      .b_id           (host.bid),
      .b_resp         (host.bresp)
  );

  // Connect the port buffers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wr
    assign wr[p].valid        = wr_valid[p];
    assign wr[p].addr         = wr_beat[p].addr;
    assign wr[p].data         = wr_beat[p].data;
    assign wr[p].strb         = wr_beat[p].strb;
    assign wr[p].first        = wr_beat[p].first;
    assign wr[p].last         = wr_beat[p].last;
    assign wr[p].combine      = wr_beat[p].combine;
    assign wr[p].barrier      = wr_beat[p].barrier;
    assign wr[p].db_touch     = wr_beat[p].db_touch;
    assign wr[p].db_full      = wr_beat[p].db_full;
    assign wr[p].db_index     = wr_beat[p].db_index;
    assign wr_ready[p]        = wr[p].ready;
    assign wr_barrier_done[p] = wr[p].barrier_done;
  end

  // Sink the read request and WLAST
  // Reads are not built yet, and the beat count of the AW marks the last beat.
  logic unused_host;
  assign unused_host = ^{
    host.wlast,
    host.arid,
    host.araddr,
    host.arlen,
    host.arsize,
    host.arburst,
    host.arcache,
    host.arvalid
  };

  // PLACEHOLDER read path
  assign host.arready = 1'b0;
  assign rdord.valid = 1'b0;
  assign rdord.id = '0;
  assign rdord.local_resp = 1'b0;
  assign rdord.port = '0;
  assign rdord.len = '0;
  assign rdord.resp = '0;
  assign rdord.ones = 1'b0;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_np
    assign np[p].valid = 1'b0;
    assign np[p].kind = NP_MRD;
    assign np[p].addr = '0;
    assign np[p].bdf = '0;
    assign np[p].len = '0;
    assign np[p].first_be = '0;
    assign np[p].last_be = '0;
    assign np[p].wdata = '0;
    assign np[p].id = '0;
    assign np[p].b_slot = '0;
    assign np[p].shape = '0;
  end

endmodule
