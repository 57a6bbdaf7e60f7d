// Host slave response checker

module odr_mmio_host_checker
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter int WRITE_DEPTH = 2 * B_DEPTH,
    parameter int READ_DEPTH = 16,
    parameter int AW_ORDER_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // Host slave
    input logic [ AXI_ID_W-1:0] awid,
    input logic [   ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [          2:0] awsize,
    input logic [          1:0] awburst,
    input logic                 awvalid,
    input logic                 awready,
    input logic [   STRB_W-1:0] wstrb,
    input logic                 wvalid,
    input logic                 wready,
    input logic [ AXI_ID_W-1:0] bid,
    input logic [          1:0] bresp,
    input logic                 bvalid,
    input logic                 bready,
    input logic [ AXI_ID_W-1:0] arid,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic                 arvalid,
    input logic                 arready,
    input logic [ AXI_ID_W-1:0] rid,
    input logic                 rlast,
    input logic                 rvalid,
    input logic                 rready,

    // Configuration writes to the ports and their completions
    input logic    [NUM_PORTS-1:0]                    np_valid,
    input logic    [NUM_PORTS-1:0]                    np_ready,
    input np_req_t [NUM_PORTS-1:0]                    np_req,
    input logic    [NUM_PORTS-1:0]                    cfg_done_valid,
    input logic    [NUM_PORTS-1:0][     AXI_ID_W-1:0] cfg_done_id,
    input logic    [NUM_PORTS-1:0][HOST_B_SLOT_W-1:0] cfg_done_slot,
    input logic    [NUM_PORTS-1:0][              1:0] cfg_done_resp,

    input logic      [NUM_PORTS-1:0] contained,
    input port_cfg_t                 port_cfg [NUM_PORTS],
    input logic                      err_all_ones
);

  localparam int WPTR_W = $clog2(WRITE_DEPTH);
  localparam int RPTR_W = $clog2(READ_DEPTH);
  localparam int OPTR_W = $clog2(AW_ORDER_DEPTH);
  localparam int READS_PER_ID = 8;

  typedef struct packed {
    logic              cfg;
    logic [PORT_W-1:0] port;
  } target_t;

  // Configuration window decode of the specification
  // A memory window of a lower port takes precedence, and only one INCR beat to device 0 is
  // forwarded.
  function automatic target_t decode(input logic [ADDR_W-1:0] addr, input logic [1:0] burst,
                                     input logic [2:0] size, input logic [AXI_LEN_W-1:0] len);
    target_t result;
    logic    found;
    result = '0;
    found  = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int                size_log2;
      logic [ADDR_W-1:0] base;
      logic              mem_hit;
      logic              cfg_hit;

      size_log2 = (port_cfg[p].mem_size_log2 < 12) ? 12 : int'(port_cfg[p].mem_size_log2);
      base      = {port_cfg[p].mem_axi_base, 12'h000};
      mem_hit   = port_cfg[p].mem_en && ((addr >> size_log2) == (base >> size_log2));
      cfg_hit   = port_cfg[p].cfg_en && (addr[ADDR_W-1:20] == port_cfg[p].cfg_axi_base);
      if (!found && (mem_hit || cfg_hit)) begin
        found       = 1'b1;
        result.cfg  = cfg_hit && !mem_hit;
        result.port = PORT_W'(p);
      end
    end
    result.cfg = result.cfg && (burst == AXI_BURST_INCR) && (size <= 3'd5) && (len == '0) &&
        (addr[19:15] == '0);
    return result;
  endfunction

  // Strobes of the beat's lanes enable at most one DW
  function automatic logic one_dw(input logic [ADDR_W-1:0] addr, input logic [2:0] size,
                                  input logic [STRB_W-1:0] strb);
    logic [BEAT_OFF_W-1:0]  first;
    logic [BEAT_OFF_W-1:0]  last;
    logic [DW_PER_BEAT-1:0] dw_any;
    first  = addr[BEAT_OFF_W-1:0];
    last   = first | BEAT_OFF_W'((1 << size) - 1);
    dw_any = '0;
    for (int l = 0; l < STRB_W; l++) begin
      if (strb[l] && (BEAT_OFF_W'(l) >= first) && (BEAT_OFF_W'(l) <= last)) begin
        dw_any[l/4] = 1'b1;
      end
    end
    return (dw_any & (dw_any - 1'b1)) == '0;
  endfunction

  logic                     aw_fire;
  logic                     w_fire;
  logic                     b_fire;
  logic                     ar_fire;
  logic                     r_fire;
  logic [    NUM_PORTS-1:0] np_cfg_fire;
  target_t                  aw_target;

  // Writes of every ID in AW order
  logic [       ADDR_W-1:0] wr_addr       [AXI_IDS] [WRITE_DEPTH];
  logic [              2:0] wr_size       [AXI_IDS] [WRITE_DEPTH];
  logic [              1:0] wr_burst      [AXI_IDS] [WRITE_DEPTH];
  target_t                  wr_target     [AXI_IDS] [WRITE_DEPTH];
  logic                     wr_w_done     [AXI_IDS] [WRITE_DEPTH];
  logic                     wr_loose      [AXI_IDS] [WRITE_DEPTH];
  logic                     wr_cfg_firm   [AXI_IDS] [WRITE_DEPTH];
  logic                     wr_cfg_sent   [AXI_IDS] [WRITE_DEPTH];
  logic                     wr_cfg_done   [AXI_IDS] [WRITE_DEPTH];
  logic                     wr_cfg_failed [AXI_IDS] [WRITE_DEPTH];
  logic [       PORT_W-1:0] wr_cfg_port   [AXI_IDS] [WRITE_DEPTH];
  logic [              1:0] wr_cfg_resp   [AXI_IDS] [WRITE_DEPTH];
  logic [       WPTR_W-1:0] wr_head       [AXI_IDS];
  logic [       WPTR_W-1:0] wr_tail       [AXI_IDS];
  logic [         WPTR_W:0] wr_count      [AXI_IDS];

  // Writes waiting for W beats, in AW order across IDs
  logic [     AXI_ID_W-1:0] order_id      [AW_ORDER_DEPTH];
  logic [       WPTR_W-1:0] order_index   [AW_ORDER_DEPTH];
  logic [    AXI_LEN_W-1:0] order_len     [AW_ORDER_DEPTH];
  logic [       OPTR_W-1:0] order_head;
  logic [       OPTR_W-1:0] order_tail;
  logic [         OPTR_W:0] order_count;
  logic [    AXI_LEN_W-1:0] w_beat;
  logic                     w_last;
  logic [     AXI_ID_W-1:0] w_id;
  logic [       WPTR_W-1:0] w_index;

  // Reads of every ID in AR order
  logic [    AXI_LEN_W-1:0] rd_len        [AXI_IDS] [ READ_DEPTH];
  logic [       RPTR_W-1:0] rd_head       [AXI_IDS];
  logic [       RPTR_W-1:0] rd_tail       [AXI_IDS];
  logic [         RPTR_W:0] rd_count      [AXI_IDS];
  logic [    AXI_LEN_W-1:0] r_beat        [AXI_IDS];

  // Some ID holds eight reads
  logic                     reads_full;

  // Oldest write of the B
  logic [       WPTR_W-1:0] b_index;
  logic                     b_w_done;
  logic                     b_cfg_owed;
  logic                     b_cfg_done;
  logic                     b_cfg_failed;
  logic [              1:0] b_cfg_resp;
  logic [              1:0] err_resp;

  // Write that a configuration request or completion names by ID and slot
  logic [    NUM_PORTS-1:0] req_found;
  logic [    NUM_PORTS-1:0] req_owned;
  logic [    NUM_PORTS-1:0][WPTR_W-1:0] req_index;
  logic [    NUM_PORTS-1:0] done_found;
  logic [    NUM_PORTS-1:0] done_owned;
  logic [    NUM_PORTS-1:0][WPTR_W-1:0] done_index;

  assign aw_fire   = awvalid && awready;
  assign w_fire    = wvalid && wready;
  assign b_fire    = bvalid && bready;
  assign ar_fire   = arvalid && arready;
  assign r_fire    = rvalid && rready;
  assign aw_target = decode(awaddr, awburst, awsize, awlen);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cfg_fire
    assign np_cfg_fire[p] = np_valid[p] && np_ready[p] && (np_req[p].kind == NP_CFGWR);
  end

  assign w_id    = order_id[order_head];
  assign w_index = order_index[order_head];
  assign w_last  = (w_beat == order_len[order_head]);

  // Find the outstanding write of an ID that holds a slot
  // Slots are handed out per ID in AW order, so the write sits the slot's distance past the
  // oldest one.
  function automatic logic [WPTR_W:0] slot_offset(input logic [AXI_ID_W-1:0] id,
                                                  input logic [HOST_B_SLOT_W-1:0] slot);
    logic [HOST_B_SLOT_W-1:0] oldest;
    oldest = HOST_B_SLOT_W'(wr_head[id]);
    return (WPTR_W + 1)'(HOST_B_SLOT_W'(slot - oldest));
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [WPTR_W:0]     offset;
      logic [AXI_ID_W-1:0] id;

      id            = np_req[p].id;
      offset        = slot_offset(id, np_req[p].b_slot);
      req_index[p]  = wr_head[id] + WPTR_W'(offset);
      req_found[p]  = offset < wr_count[id];
      req_owned[p]  = req_found[p] && wr_w_done[id][req_index[p]] &&
          (wr_cfg_firm[id][req_index[p]] ||
           (wr_loose[id][req_index[p]] && wr_target[id][req_index[p]].cfg)) &&
          !wr_cfg_sent[id][req_index[p]];

      id            = cfg_done_id[p];
      offset        = slot_offset(id, cfg_done_slot[p]);
      done_index[p] = wr_head[id] + WPTR_W'(offset);
      done_found[p] = offset < wr_count[id];
      done_owned[p] = done_found[p] && wr_cfg_sent[id][done_index[p]] &&
          !wr_cfg_done[id][done_index[p]] && (wr_cfg_port[id][done_index[p]] == PORT_W'(p));
    end
  end

  assign b_index      = wr_head[bid];
  assign b_w_done     = wr_w_done[bid][b_index];
  assign b_cfg_owed   = wr_cfg_firm[bid][b_index] || wr_cfg_sent[bid][b_index];
  assign b_cfg_done   = wr_cfg_done[bid][b_index];
  assign b_cfg_failed = wr_cfg_failed[bid][b_index];
  assign b_cfg_resp   = wr_cfg_resp[bid][b_index];
  assign err_resp     = err_all_ones ? AXI_OKAY : AXI_SLVERR;

  // Follow every write from AW through W, request and completion to B
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < AXI_IDS; i++) begin
        wr_head[i]  <= '0;
        wr_tail[i]  <= '0;
        wr_count[i] <= '0;
      end
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
      w_beat      <= '0;
    end else begin
      // Loosen the expectation of a write whose port is contained before its data arrives
      for (int i = 0; i < AXI_IDS; i++) begin
        for (int k = 0; k < WRITE_DEPTH; k++) begin
          if (!wr_w_done[i][k] && contained[wr_target[i][k].port]) begin
            wr_loose[i][k] <= 1'b1;
          end
        end
      end

      // Fail an owed configuration write whose port is contained before its completion
      for (int i = 0; i < AXI_IDS; i++) begin
        for (int k = 0; k < WRITE_DEPTH; k++) begin
          if ((wr_cfg_firm[i][k] || wr_cfg_sent[i][k]) && !wr_cfg_done[i][k] &&
              contained[wr_target[i][k].port]) begin
            wr_cfg_failed[i][k] <= 1'b1;
          end
        end
      end

      if (aw_fire) begin
        wr_addr[awid][wr_tail[awid]]       <= awaddr;
        wr_size[awid][wr_tail[awid]]       <= awsize;
        wr_burst[awid][wr_tail[awid]]      <= awburst;
        wr_target[awid][wr_tail[awid]]     <= aw_target;
        wr_w_done[awid][wr_tail[awid]]     <= 1'b0;
        wr_loose[awid][wr_tail[awid]]      <= contained[aw_target.port];
        wr_cfg_firm[awid][wr_tail[awid]]   <= 1'b0;
        wr_cfg_sent[awid][wr_tail[awid]]   <= 1'b0;
        wr_cfg_done[awid][wr_tail[awid]]   <= 1'b0;
        wr_cfg_failed[awid][wr_tail[awid]] <= 1'b0;
        wr_tail[awid]                      <= wr_tail[awid] + 1'b1;
        order_id[order_tail]               <= awid;
        order_index[order_tail]            <= wr_tail[awid];
        order_len[order_tail]              <= awlen;
        order_tail                         <= order_tail + 1'b1;
      end

      // Expect a CfgWr0 for a configuration write whose decode held from AW to its beat
      // A window changed in that time leaves either decode possible, so the write is loosened.
      if (w_fire) begin
        w_beat <= w_last ? '0 : w_beat + 1'b1;
        if (w_last) begin
          target_t now;
          logic    moved;
          logic    loose;

          now = decode(wr_addr[w_id][w_index], wr_burst[w_id][w_index], wr_size[w_id][w_index],
                       '0);
          moved = (now != wr_target[w_id][w_index]);
          loose = wr_loose[w_id][w_index] || contained[wr_target[w_id][w_index].port] || moved;
          wr_w_done[w_id][w_index]   <= 1'b1;
          wr_loose[w_id][w_index]    <= loose;
          if (moved) begin
            wr_target[w_id][w_index].cfg <= wr_target[w_id][w_index].cfg || now.cfg;
          end
          wr_cfg_firm[w_id][w_index] <= wr_target[w_id][w_index].cfg && !loose &&
              one_dw(wr_addr[w_id][w_index], wr_size[w_id][w_index], wstrb);
          order_head                 <= order_head + 1'b1;
        end
      end
      order_count <= order_count + (OPTR_W + 1)'(aw_fire) - (OPTR_W + 1)'(w_fire && w_last);

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (np_cfg_fire[p] && req_found[p]) begin
          wr_cfg_sent[np_req[p].id][req_index[p]] <= 1'b1;
          wr_cfg_port[np_req[p].id][req_index[p]] <= PORT_W'(p);
        end
        if (cfg_done_valid[p] && done_found[p]) begin
          wr_cfg_done[cfg_done_id[p]][done_index[p]] <= 1'b1;
          wr_cfg_resp[cfg_done_id[p]][done_index[p]] <= cfg_done_resp[p];
        end
      end

      if (b_fire) begin
        wr_head[bid] <= wr_head[bid] + 1'b1;
      end
      for (int i = 0; i < AXI_IDS; i++) begin
        wr_count[i] <= wr_count[i] + (WPTR_W + 1)'(aw_fire && (awid == AXI_ID_W'(i))) -
            (WPTR_W + 1)'(b_fire && (bid == AXI_ID_W'(i)) && (wr_count[i] != '0));
      end
    end
  end

  // Follow every read from AR to its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < AXI_IDS; i++) begin
        rd_head[i]  <= '0;
        rd_tail[i]  <= '0;
        rd_count[i] <= '0;
        r_beat[i]   <= '0;
      end
    end else begin
      if (ar_fire) begin
        rd_len[arid][rd_tail[arid]] <= arlen;
        rd_tail[arid]               <= rd_tail[arid] + 1'b1;
      end
      if (r_fire) begin
        r_beat[rid] <= rlast ? '0 : r_beat[rid] + 1'b1;
        if (rlast) begin
          rd_head[rid] <= rd_head[rid] + 1'b1;
        end
      end
      for (int i = 0; i < AXI_IDS; i++) begin
        rd_count[i] <= rd_count[i] + (RPTR_W + 1)'(ar_fire && (arid == AXI_ID_W'(i))) -
            (RPTR_W + 1)'(r_fire && rlast && (rid == AXI_ID_W'(i)) && (rd_count[i] != '0));
      end
    end
  end

  always_comb begin
    reads_full = 1'b0;
    for (int i = 0; i < AXI_IDS; i++) begin
      reads_full |= rd_count[i] >= (RPTR_W + 1)'(READS_PER_ID);
    end
  end

  // B answers the oldest outstanding write of its ID after its last W beat
  a_mmio_b_answers :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> (wr_count[bid] != '0) && b_w_done)
  else
    $error(
        "B of ID %0d with %0d writes outstanding, oldest W done %0d", bid, wr_count[bid], b_w_done
    );
  c_mmio_b_answers :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && (wr_count[bid] > 1));

  // B of a configuration write follows its completion and carries its response
  // A write that containment fails before its completion is answered with the error response alone.
  a_mmio_cfg_b_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire && (wr_count[bid] != '0) && b_cfg_owed |->
      (b_cfg_done ? (bresp == b_cfg_resp) : (b_cfg_failed && (bresp == err_resp))))
  else
    $error(
        "B of configuration write of ID %0d: done %0d, failed %0d, response %0d, completion %0d",
        bid,
        b_cfg_done,
        b_cfg_failed,
        bresp,
        b_cfg_resp
    );
  c_mmio_cfg_b_after_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_fire && (wr_count[bid] != '0) && b_cfg_owed && (bresp != AXI_OKAY));

  c_mmio_cfg_b_okay :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_fire && (wr_count[bid] != '0) && b_cfg_owed && (bresp == AXI_OKAY));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // CfgWr0 belongs to a configuration write whose data has arrived and that has none yet
    a_mmio_cfg_request_owned :
    assert property (@(posedge clk) disable iff (!rst_n) np_cfg_fire[p] |-> req_owned[p])
    else
      $error(
          "port %0d CfgWr0 of ID %0d slot %0d matches no configuration write", p,
          np_req[p].id,
          np_req[p].b_slot
      );
    c_mmio_cfg_request_owned :
    cover property (@(posedge clk) disable iff (!rst_n) np_cfg_fire[p] && (wr_count[np_req[p].id] > 1));

    // Every completion ends exactly one CfgWr0 of its port
    a_mmio_cfg_done_owned :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_done_valid[p] |-> done_owned[p])
    else
      $error(
          "port %0d configuration completion of ID %0d slot %0d matches no CfgWr0", p,
          cfg_done_id[p],
          cfg_done_slot[p]
      );
    c_mmio_cfg_done_owned :
    cover property (@(posedge clk) disable iff (!rst_n)
        cfg_done_valid[p] && (wr_count[cfg_done_id[p]] > 1));
  end

  // R beats answer the oldest read of their ID, and RLAST ends it on its last beat
  a_mmio_r_answers :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> rd_count[rid] != '0)
  else $error("R beat of ID %0d without an outstanding read", rid);
  c_mmio_r_answers :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && rlast && (rd_count[rid] > 1));

  a_mmio_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && (rd_count[rid] != '0) |->
      (rlast == (r_beat[rid] == rd_len[rid][rd_head[rid]])))
  else
    $error(
        "R beat %0d of ID %0d with RLAST %0d, read of ARLEN %0d", r_beat[rid], rid, rlast,
        rd_len[rid][rd_head[rid]]
    );
  c_mmio_rlast :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && rlast && (rd_len[rid][rd_head[rid]] != '0));

  // AR of any ID waits while one ID has 8 reads outstanding
  a_mmio_ar_id_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !reads_full)
  else $error("AR of ID %0d accepted while an ID has %0d reads outstanding", arid, READS_PER_ID);
  c_mmio_ar_id_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_fire && (rd_count[arid] == (RPTR_W + 1)'(READS_PER_ID - 1)));

  c_mmio_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && reads_full);

  // W beats follow their AW
  a_mmio_w_owned :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> order_count != '0)
  else $error("W beat without an AW owing data");
  c_mmio_w_owned :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && w_last && (order_count > 1));

endmodule

bind odr_top odr_mmio_host_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_mmio_host_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .awid          (s_axi_awid),
    .awaddr        (s_axi_awaddr),
    .awlen         (s_axi_awlen),
    .awsize        (s_axi_awsize),
    .awburst       (s_axi_awburst),
    .awvalid       (s_axi_awvalid),
    .awready       (s_axi_awready),
    .wstrb         (s_axi_wstrb),
    .wvalid        (s_axi_wvalid),
    .wready        (s_axi_wready),
    .bid           (s_axi_bid),
    .bresp         (s_axi_bresp),
    .bvalid        (s_axi_bvalid),
    .bready        (s_axi_bready),
    .arid          (s_axi_arid),
    .arlen         (s_axi_arlen),
    .arvalid       (s_axi_arvalid),
    .arready       (s_axi_arready),
    .rid           (s_axi_rid),
    .rlast         (s_axi_rlast),
    .rvalid        (s_axi_rvalid),
    .rready        (s_axi_rready),
    .np_valid      (u_mmio.np_valid),
    .np_ready      (u_mmio.np_ready),
    .np_req        (u_mmio.np_req),
    .cfg_done_valid(u_mmio.cfg_done_valid),
    .cfg_done_id   (u_mmio.cfg_done_id),
    .cfg_done_slot (u_mmio.cfg_done_slot),
    .cfg_done_resp (u_mmio.cfg_done_resp),
    .contained     (u_mmio.contained),
    .port_cfg      (port_cfg),
    .err_all_ones  (glb_cfg.err_all_ones)
);
