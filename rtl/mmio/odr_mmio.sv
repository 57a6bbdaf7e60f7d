// Host MMIO target

module odr_mmio
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic               clk,
    input logic               rst_n,
          odr_axi_if.slave_wa host,
          odr_wr_if.src       wr      [NUM_PORTS],
          odr_np_if.src       np      [NUM_PORTS],
          odr_rdord_if.src    rdord,
    input port_cfg_t          port_cfg[NUM_PORTS],
    input glb_cfg_t           glb_cfg
);

  localparam int NPQ_COUNT_W = $clog2(NPQ_DEPTH + 1);

  // Port state
  logic     [   NUM_PORTS-1:0]                  contained;
  logic     [             1:0]                  err_resp;

  // Response slot allocation
  logic                                         alloc_valid;
  logic     [    AXI_ID_W-1:0]                  alloc_id;
  logic     [     AXI_IDS-1:0]                  alloc_full;
  logic     [     AXI_IDS-1:0][   B_SLOT_W-1:0] alloc_slot;

  // Decoded response
  logic                                         resp_valid;
  logic     [    AXI_ID_W-1:0]                  resp_id;
  logic     [    B_SLOT_W-1:0]                  resp_slot;
  logic     [             1:0]                  resp_code;
  logic                                         resp_barrier;
  logic     [      PORT_W-1:0]                  resp_port;

  // Command queue head
  logic                                         cmd_valid;
  logic                                         cmd_ready;
  logic     [      PORT_W-1:0]                  cmd_port;
  wr_cmd_t                                      cmd;

  // Beats to the port buffers
  logic     [   NUM_PORTS-1:0]                  wr_valid;
  logic     [   NUM_PORTS-1:0]                  wr_ready;
  wr_beat_t [   NUM_PORTS-1:0]                  wr_beat;
  logic     [   NUM_PORTS-1:0]                  wr_barrier_done;
  logic     [   NUM_PORTS-1:0]                  wr_barrier_fail;

  // Write completion
  logic     [   NUM_PORTS-1:0]                  fwd_done_valid;
  logic     [   NUM_PORTS-1:0]                  fwd_done_fail;
  logic     [   NUM_PORTS-1:0][   AXI_ID_W-1:0] fwd_done_id;
  logic     [   NUM_PORTS-1:0][   B_SLOT_W-1:0] fwd_done_slot;
  logic                                         drop_done_valid;
  logic     [    AXI_ID_W-1:0]                  drop_done_id;
  logic     [    B_SLOT_W-1:0]                  drop_done_slot;

  // Configuration writes
  logic                                         cw_valid;
  logic                                         cw_ready;
  logic     [      PORT_W-1:0]                  cw_port;
  np_req_t                                      cw_req;
  logic                                         cfg_drop_valid;
  logic     [    AXI_ID_W-1:0]                  cfg_drop_id;
  logic     [    B_SLOT_W-1:0]                  cfg_drop_slot;
  logic     [   NUM_PORTS-1:0]                  cfg_done_valid;
  logic     [   NUM_PORTS-1:0][   AXI_ID_W-1:0] cfg_done_id;
  logic     [   NUM_PORTS-1:0][   B_SLOT_W-1:0] cfg_done_slot;
  logic     [   NUM_PORTS-1:0][            1:0] cfg_done_resp;

  // Forwarded reads
  logic                                         rd_valid;
  logic                                         rd_ready;
  np_kind_e                                     rd_kind;
  logic     [      PORT_W-1:0]                  rd_port;
  logic     [      PAGE_W-1:0]                  rd_page;
  logic     [  PAGE_OFF_W-1:0]                  rd_start;
  logic     [  PAGE_OFF_W-1:0]                  rd_end;
  logic     [             2:0]                  rd_size;
  logic     [    AXI_ID_W-1:0]                  rd_id;
  logic     [            15:0]                  rd_bdf;
  logic     [             3:0]                  rd_first_be;

  // Requests to the ports
  logic     [   NUM_PORTS-1:0]                  np_valid;
  logic     [   NUM_PORTS-1:0]                  np_ready;
  np_req_t  [   NUM_PORTS-1:0]                  np_req;

  // Host requests held per port
  logic     [   NUM_PORTS-1:0]                  write_busy;
  logic     [   NUM_PORTS-1:0]                  read_busy;
  logic     [   NUM_PORTS-1:0]                  host_busy;

  // Occupancy of the request queues, read by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic     [   NUM_PORTS-1:0][NPQ_COUNT_W-1:0] npq_count;
  // verilator lint_on UNUSEDSIGNAL

  // Collect port state
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_state
    assign contained[p] = np[p].contained;
  end

  assign host_busy = write_busy | read_busy;

  assign err_resp = glb_cfg.err_all_ones ? AXI_OKAY : AXI_SLVERR;

  odr_mmio_decode #(
      .NUM_PORTS(NUM_PORTS)
  ) u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_cfg    (port_cfg),
      .glb_cfg     (glb_cfg),
      .contained   (contained),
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
      .cmd_port    (cmd_port),
      .cmd         (cmd)
  );

  odr_mmio_wpath #(
      .NUM_PORTS(NUM_PORTS)
  ) u_wpath (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_port       (cmd_port),
      .cmd            (cmd),
      .w_data         (host.wdata),
      .w_strb         (host.wstrb),
      .w_valid        (host.wvalid),
      .w_ready        (host.wready),
      .contained      (contained),
      .out_valid      (wr_valid),
      .out_ready      (wr_ready),
      .out_beat       (wr_beat),
      .fwd_done_valid (fwd_done_valid),
      .fwd_done_fail  (fwd_done_fail),
      .fwd_done_id    (fwd_done_id),
      .fwd_done_slot  (fwd_done_slot),
      .drop_done_valid(drop_done_valid),
      .drop_done_id   (drop_done_id),
      .drop_done_slot (drop_done_slot),
      .cw_valid       (cw_valid),
      .cw_ready       (cw_ready),
      .cw_port        (cw_port),
      .cw_req         (cw_req),
      .cfg_drop_valid (cfg_drop_valid),
      .cfg_drop_id    (cfg_drop_id),
      .cfg_drop_slot  (cfg_drop_slot)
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
      .fwd_done_fail  (fwd_done_fail),
      .fwd_done_id    (fwd_done_id),
      .fwd_done_slot  (fwd_done_slot),
      .drop_done_valid(drop_done_valid),
      .drop_done_id   (drop_done_id),
      .drop_done_slot (drop_done_slot),
      .cfg_drop_valid (cfg_drop_valid),
      .cfg_drop_id    (cfg_drop_id),
      .cfg_drop_slot  (cfg_drop_slot),
      .barrier_done   (wr_barrier_done),
      .barrier_fail   (wr_barrier_fail),
      .cfg_done_valid (cfg_done_valid),
      .cfg_done_id    (cfg_done_id),
      .cfg_done_slot  (cfg_done_slot),
      .cfg_done_resp  (cfg_done_resp),
      .err_resp       (err_resp),
      .b_valid        (host.bvalid),
      .b_ready        (host.bready),
      .b_id           (host.bid),
      .b_resp         (host.bresp),
      .port_busy      (write_busy)
  );

  odr_mmio_rdec #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rdec (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_cfg   (port_cfg),
      .glb_cfg    (glb_cfg),
      .contained  (contained),
      .ar_id      (host.arid),
      .ar_addr    (host.araddr),
      .ar_len     (host.arlen),
      .ar_size    (host.arsize),
      .ar_burst   (host.arburst),
      .ar_valid   (host.arvalid),
      .ar_ready   (host.arready),
      .r_id       (host.rid),
      .r_last     (host.rlast),
      .r_valid    (host.rvalid),
      .r_ready    (host.rready),
      .ord_valid  (rdord.valid),
      .ord_ready  (rdord.ready),
      .ord_id     (rdord.id),
      .ord_local  (rdord.local_resp),
      .ord_port   (rdord.port),
      .ord_len    (rdord.len),
      .ord_resp   (rdord.resp),
      .ord_ones   (rdord.ones),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_kind    (rd_kind),
      .rd_port    (rd_port),
      .rd_page    (rd_page),
      .rd_start   (rd_start),
      .rd_end     (rd_end),
      .rd_size    (rd_size),
      .rd_id      (rd_id),
      .rd_bdf     (rd_bdf),
      .rd_first_be(rd_first_be),
      .port_busy  (read_busy)
  );

  odr_mmio_rseg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rseg (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_kind    (rd_kind),
      .rd_port    (rd_port),
      .rd_page    (rd_page),
      .rd_start   (rd_start),
      .rd_end     (rd_end),
      .rd_size    (rd_size),
      .rd_id      (rd_id),
      .rd_bdf     (rd_bdf),
      .rd_first_be(rd_first_be),
      .cw_valid   (cw_valid),
      .cw_ready   (cw_ready),
      .cw_port    (cw_port),
      .cw_req     (cw_req),
      .np_valid   (np_valid),
      .np_ready   (np_ready),
      .np_req     (np_req),
      .queue_count(npq_count)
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
    assign wr_barrier_fail[p] = wr[p].barrier_fail;
  end

  // Connect the completion trackers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_np
    assign np[p].valid       = np_valid[p];
    assign np[p].kind        = np_req[p].kind;
    assign np[p].addr        = np_req[p].addr;
    assign np[p].bdf         = np_req[p].bdf;
    assign np[p].len         = np_req[p].len;
    assign np[p].first_be    = np_req[p].first_be;
    assign np[p].last_be     = np_req[p].last_be;
    assign np[p].wdata       = np_req[p].wdata;
    assign np[p].id          = np_req[p].id;
    assign np[p].b_slot      = np_req[p].b_slot;
    assign np[p].shape       = np_req[p].shape;
    assign np_ready[p]       = np[p].ready;
    assign cfg_done_valid[p] = np[p].wdone_valid;
    assign cfg_done_id[p]    = np[p].wdone_id;
    assign cfg_done_slot[p]  = np[p].wdone_slot;
    assign cfg_done_resp[p]  = np[p].wdone_resp;
    assign np[p].host_busy   = host_busy[p];
  end

  // Sink WLAST and the AR cache attributes
  // The beat count of the AW marks the last beat, and AxCACHE does not change a read.
  logic unused_host;
  assign unused_host = ^{host.wlast, host.arcache};

endmodule
