// MMIO target checker

module odr_mmio_checker
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter int ID_QUEUE_DEPTH = 8,
    parameter int W_QUEUE_DEPTH = 16,
    parameter int MAX_OUTSTANDING = AXI_IDS * 4,
    parameter int AR_QUEUE_DEPTH = 8,
    parameter int RD_QUEUE_DEPTH = 16,
    localparam int NPQ_COUNT_W = $clog2(NPQ_DEPTH + 1)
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
    input logic [ AXI_ID_W-1:0] arid,
    input logic [   ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [          2:0] arsize,
    input logic [          1:0] arburst,
    input logic                 arvalid,
    input logic                 arready,

    // Decoded writes
    input logic resp_valid,

    // Read order entries
    input logic                 ord_valid,
    input logic                 ord_ready,
    input logic [ AXI_ID_W-1:0] ord_id,
    input logic                 ord_local,
    input logic [   PORT_W-1:0] ord_port,
    input logic [AXI_LEN_W-1:0] ord_len,
    input logic [          1:0] ord_resp,
    input logic                 ord_ones,

    // Requests to the ports
    input logic    [NUM_PORTS-1:0]                  np_valid,
    input logic    [NUM_PORTS-1:0]                  np_ready,
    input np_req_t [NUM_PORTS-1:0]                  np_req,
    input logic    [NUM_PORTS-1:0][NPQ_COUNT_W-1:0] npq_count,
    input logic    [NUM_PORTS-1:0]                  contained,

    // Beats to the port buffers
    input logic     [NUM_PORTS-1:0] wr_valid,
    input logic     [NUM_PORTS-1:0] wr_ready,
    input wr_beat_t [NUM_PORTS-1:0] wr_beat,

    input port_cfg_t port_cfg[NUM_PORTS],
    input glb_cfg_t  glb_cfg
);

  localparam int IDQ_PTR_W = $clog2(ID_QUEUE_DEPTH);
  localparam int WQ_PTR_W = $clog2(W_QUEUE_DEPTH);
  localparam int ARQ_PTR_W = $clog2(AR_QUEUE_DEPTH);
  localparam int RDQ_PTR_W = $clog2(RD_QUEUE_DEPTH);
  localparam int SLICE_DEPTH = 2;

  typedef struct packed {
    logic              hit;
    logic              mem;
    logic              forward;
    logic              cfg;
    logic [PORT_W-1:0] port;
    logic [1:0]        code;
  } expect_t;

  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic                 ar_fire;
  logic                 ord_new;
  logic                 ord_held;
  logic [NUM_PORTS-1:0] wr_fire;
  logic [NUM_PORTS-1:0] np_fire;
  logic [          1:0] err_resp;

  assign aw_fire  = awvalid && awready;
  assign w_fire   = wvalid && wready;
  assign b_fire   = bvalid && bready;
  assign ar_fire  = arvalid && arready;
  assign wr_fire  = wr_valid & wr_ready;
  assign np_fire  = np_valid & np_ready;
  assign ord_new  = ord_valid && !ord_held;
  assign err_resp = glb_cfg.err_all_ones ? AXI_OKAY : AXI_SLVERR;

  // Expected port and outcome of a request, decoded from the window settings
  function automatic expect_t decode(input logic [ADDR_W-1:0] addr, input logic [1:0] burst,
                                     input logic [2:0] size, input logic [AXI_LEN_W-1:0] len,
                                     input logic one_dw);
    expect_t result;
    logic    shape_ok;
    result   = '0;
    shape_ok = (burst == AXI_BURST_INCR) && (size <= 3'd5);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int                size_log2;
      logic [ADDR_W-1:0] base;
      logic              mem_hit;
      logic              cfg_hit;

      size_log2 = (port_cfg[p].mem_size_log2 < 12) ? 12 : int'(port_cfg[p].mem_size_log2);
      base      = {port_cfg[p].mem_axi_base, 12'h000};
      mem_hit   = port_cfg[p].mem_en && ((addr >> size_log2) == (base >> size_log2));
      cfg_hit   = port_cfg[p].cfg_en && (addr[ADDR_W-1:20] == port_cfg[p].cfg_axi_base);
      if (!result.hit && (mem_hit || cfg_hit)) begin
        result.hit  = 1'b1;
        result.mem  = mem_hit;
        result.port = PORT_W'(p);
      end
    end
    result.forward = result.mem && shape_ok;
    result.cfg = result.hit && !result.mem && shape_ok && (len == '0) && one_dw &&
        (addr[19:15] == '0);
    if (!result.hit) begin
      result.code = AXI_DECERR;
    end else if (result.forward || glb_cfg.err_all_ones) begin
      result.code = AXI_OKAY;
    end else begin
      result.code = AXI_SLVERR;
    end
    return result;
  endfunction

  // Bytes of the first beat lie in one DW
  function automatic logic within_dw(input logic [ADDR_W-1:0] addr, input logic [2:0] size);
    logic [11:0] last;
    last = addr[11:0] | ((12'd1 << size) - 1'b1);
    return last[11:2] == addr[11:2];
  endfunction

  expect_t aw_expect;
  assign aw_expect = decode(awaddr, awburst, awsize, awlen, 1'b1);

  // Expected responses per ID
  logic    [          1:0] id_resp       [       AXI_IDS] [ID_QUEUE_DEPTH];
  logic                    id_any_code   [       AXI_IDS] [ID_QUEUE_DEPTH];
  logic                    id_contained  [       AXI_IDS] [ID_QUEUE_DEPTH];
  logic    [   PORT_W-1:0] id_port       [       AXI_IDS] [ID_QUEUE_DEPTH];
  logic    [IDQ_PTR_W-1:0] id_wr_ptr     [       AXI_IDS];
  logic    [IDQ_PTR_W-1:0] id_rd_ptr     [       AXI_IDS];
  logic    [  IDQ_PTR_W:0] id_count      [       AXI_IDS];

  // Writes waiting for their W beats, in AW order
  logic                    wq_forward    [ W_QUEUE_DEPTH];
  logic    [   PORT_W-1:0] wq_port       [ W_QUEUE_DEPTH];
  logic    [AXI_LEN_W-1:0] wq_len        [ W_QUEUE_DEPTH];
  logic    [ WQ_PTR_W-1:0] wq_wr_ptr;
  logic    [ WQ_PTR_W-1:0] wq_rd_ptr;
  logic    [ WQ_PTR_W-1:0] wq_dec_ptr;
  logic    [   WQ_PTR_W:0] wq_count;
  logic    [AXI_LEN_W-1:0] w_beat;

  logic    [         31:0] outstanding;
  logic    [         31:0] port_beats    [     NUM_PORTS];
  logic                    head_forward;
  logic    [   PORT_W-1:0] head_port;
  logic                    head_last;

  // AWs not yet decoded
  logic    [          3:0] aw_undecoded;

  // Reads between the AR handshake and their order entry
  logic    [ AXI_ID_W-1:0] arq_id        [AR_QUEUE_DEPTH];
  logic    [   ADDR_W-1:0] arq_addr      [AR_QUEUE_DEPTH];
  logic    [AXI_LEN_W-1:0] arq_len       [AR_QUEUE_DEPTH];
  logic    [          2:0] arq_size      [AR_QUEUE_DEPTH];
  expect_t                 arq_expect    [AR_QUEUE_DEPTH];
  logic                    arq_contained [AR_QUEUE_DEPTH];
  logic    [ARQ_PTR_W-1:0] arq_wr_ptr;
  logic    [ARQ_PTR_W-1:0] arq_rd_ptr;
  logic    [  ARQ_PTR_W:0] arq_count;
  expect_t                 ar_expect;
  expect_t                 arq_head;
  logic    [   ADDR_W-1:0] arq_head_addr;

  // Forwarded reads per port, in order entry order
  logic    [ AXI_ID_W-1:0] rdq_id        [     NUM_PORTS] [RD_QUEUE_DEPTH];
  logic                    rdq_cfg       [     NUM_PORTS] [RD_QUEUE_DEPTH];
  logic    [         11:0] rdq_end       [     NUM_PORTS] [RD_QUEUE_DEPTH];
  logic    [          2:0] rdq_size      [     NUM_PORTS] [RD_QUEUE_DEPTH];
  logic    [         61:0] rdq_addr      [     NUM_PORTS] [RD_QUEUE_DEPTH];
  logic    [         15:0] rdq_bdf       [     NUM_PORTS] [RD_QUEUE_DEPTH];
  logic    [RDQ_PTR_W-1:0] rdq_wr_ptr    [     NUM_PORTS];
  logic    [RDQ_PTR_W-1:0] rdq_rd_ptr    [     NUM_PORTS];
  logic    [  RDQ_PTR_W:0] rdq_count     [     NUM_PORTS];
  logic    [         61:0] rd_next       [     NUM_PORTS];
  logic                    rd_started    [     NUM_PORTS];

  assign head_forward  = wq_forward[wq_rd_ptr];
  assign head_port     = wq_port[wq_rd_ptr];
  assign head_last     = (w_beat == wq_len[wq_rd_ptr]);
  assign ar_expect     = decode(araddr, arburst, arsize, arlen, within_dw(araddr, arsize));
  assign arq_head      = arq_expect[arq_rd_ptr];
  assign arq_head_addr = arq_addr[arq_rd_ptr];

  // PCIe DW address of a forwarded read
  function automatic logic [61:0] pcie_dw(input logic [ADDR_W-1:0] addr,
                                          input logic [PORT_W-1:0] port);
    int                size_log2;
    logic [ADDR_W-1:0] mask;
    logic [ADDR_W-1:0] pcie;
    size_log2 = (port_cfg[port].mem_size_log2 < 12) ? 12 : int'(port_cfg[port].mem_size_log2);
    mask      = (ADDR_W'(1) << size_log2) - 1'b1;
    pcie      = ({port_cfg[port].mem_pcie_base, 12'h000} & ~mask) | (addr & mask);
    return pcie[ADDR_W-1:2];
  endfunction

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
      wq_dec_ptr  <= '0;
      wq_count    <= '0;
      w_beat      <= '0;
      outstanding <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_beats[p] <= '0;
      end
    end else begin
      // Note containment seen by a write that is still owed its B
      for (int i = 0; i < AXI_IDS; i++) begin
        for (int q = 0; q < ID_QUEUE_DEPTH; q++) begin
          if (contained[id_port[i][q]]) begin
            id_contained[i][q] <= 1'b1;
          end
        end
      end

      if (aw_fire) begin
        id_resp[awid][id_wr_ptr[awid]]      <= aw_expect.code;
        id_any_code[awid][id_wr_ptr[awid]]  <= aw_expect.cfg;
        id_port[awid][id_wr_ptr[awid]]      <= aw_expect.port;
        id_contained[awid][id_wr_ptr[awid]] <= aw_expect.hit && contained[aw_expect.port];
        id_wr_ptr[awid]                     <= id_wr_ptr[awid] + 1'b1;
        wq_forward[wq_wr_ptr]               <= aw_expect.forward;
        wq_port[wq_wr_ptr]                  <= aw_expect.port;
        wq_len[wq_wr_ptr]                   <= awlen;
        wq_wr_ptr                           <= wq_wr_ptr + 1'b1;
      end

      // Drop the write if its port is contained at decode
      // The target decides forwarding in the decode cycle, and the beats of a dropped write never
      // reach the buffer, so they must not count as in flight.
      if (resp_valid) begin
        if (contained[wq_port[wq_dec_ptr]]) begin
          wq_forward[wq_dec_ptr] <= 1'b0;
        end
        wq_dec_ptr <= wq_dec_ptr + 1'b1;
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

  // Track the AW slice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_undecoded <= '0;
    end else begin
      aw_undecoded <= aw_undecoded + 4'(aw_fire) - 4'(resp_valid);
    end
  end

  // Track reads from AR to their order entry and on to their port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arq_wr_ptr <= '0;
      arq_rd_ptr <= '0;
      arq_count  <= '0;
      ord_held   <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        rdq_wr_ptr[p] <= '0;
        rdq_rd_ptr[p] <= '0;
        rdq_count[p]  <= '0;
        rd_started[p] <= 1'b0;
      end
    end else begin
      ord_held <= ord_valid && !ord_ready;

      for (int q = 0; q < AR_QUEUE_DEPTH; q++) begin
        if (arq_expect[q].hit && contained[arq_expect[q].port]) begin
          arq_contained[q] <= 1'b1;
        end
      end

      if (ar_fire) begin
        arq_id[arq_wr_ptr]        <= arid;
        arq_addr[arq_wr_ptr]      <= araddr;
        arq_len[arq_wr_ptr]       <= arlen;
        arq_size[arq_wr_ptr]      <= arsize;
        arq_expect[arq_wr_ptr]    <= ar_expect;
        arq_contained[arq_wr_ptr] <= ar_expect.hit && contained[ar_expect.port];
        arq_wr_ptr                <= arq_wr_ptr + 1'b1;
      end
      if (ord_new) begin
        arq_rd_ptr <= arq_rd_ptr + 1'b1;
      end
      arq_count <= arq_count + (ARQ_PTR_W + 1)'(ar_fire) - (ARQ_PTR_W + 1)'(ord_new);

      for (int p = 0; p < NUM_PORTS; p++) begin
        logic push;
        logic pop;

        push = ord_new && !ord_local && (ord_port == PORT_W'(p));
        pop  = np_fire[p] && (np_req[p].kind != NP_CFGWR) && np_req[p].shape.rlast;
        if (push) begin
          logic [11:0] size_mask;
          logic [12:0] end_sum;

          size_mask = (12'd1 << arq_size[arq_rd_ptr]) - 1'b1;
          end_sum   = 13'(arq_head_addr[11:0] | size_mask) +
              (13'(arq_len[arq_rd_ptr]) << arq_size[arq_rd_ptr]);
          rdq_id[p][rdq_wr_ptr[p]] <= arq_id[arq_rd_ptr];
          rdq_cfg[p][rdq_wr_ptr[p]] <= !arq_head.mem;
          rdq_end[p][rdq_wr_ptr[p]] <= end_sum[11:0];
          rdq_size[p][rdq_wr_ptr[p]] <= arq_size[arq_rd_ptr];
          rdq_addr[p][rdq_wr_ptr[p]] <= arq_head.mem ? pcie_dw(
              arq_head_addr, PORT_W'(p)
          ) : 62'(arq_head_addr[11:0]) >> 2;
          rdq_bdf[p][rdq_wr_ptr[p]] <= {port_cfg[p].sec_bus, arq_head_addr[19:12]};
          rdq_wr_ptr[p] <= rdq_wr_ptr[p] + 1'b1;
        end
        if (pop) begin
          rdq_rd_ptr[p] <= rdq_rd_ptr[p] + 1'b1;
        end
        rdq_count[p] <= rdq_count[p] + (RDQ_PTR_W + 1)'(push) - (RDQ_PTR_W + 1)'(pop);

        // Follow the read through its segments
        if (np_fire[p] && (np_req[p].kind == NP_MRD)) begin
          rd_started[p] <= !np_req[p].shape.rlast;
          rd_next[p]    <= np_req[p].addr + 62'(np_req[p].len);
        end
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

  a_mmio_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("AR changed before arready");
  c_mmio_ar_stable :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && !arready);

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

    // Requests hold until the tracker takes them
    a_mmio_np_stable :
    assert property (@(posedge clk) disable iff (!rst_n) np_valid[p] && !np_ready[p] |=>
        np_valid[p] && $stable(
        np_req[p]
    ))
    else $error("port %0d request changed before ready", p);
    c_mmio_np_stable :
    cover property (@(posedge clk) disable iff (!rst_n) np_valid[p] && !np_ready[p]);

    // Request queue stays within its depth, and a full queue holds only its own port
    a_mmio_npq_depth :
    assert property (@(posedge clk) disable iff (!rst_n) npq_count[p] <= NPQ_COUNT_W'(NPQ_DEPTH))
    else $error("port %0d request queue holds %0d", p, npq_count[p]);
    c_mmio_npq_full :
    cover property (@(posedge clk) disable iff (!rst_n)
        (npq_count[p] == NPQ_COUNT_W'(NPQ_DEPTH)) && arvalid && !arready);

    c_mmio_np_pass :
    cover property (@(posedge clk) disable iff (!rst_n)
        np_valid[p] && !np_ready[p] && ((np_fire & ~(NUM_PORTS'(1) << p)) != '0));

    // Every read request belongs to a read forwarded to this port
    a_mmio_np_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        np_fire[p] && (np_req[p].kind != NP_CFGWR) |->
        (rdq_count[p] != '0) && (np_req[p].id == rdq_id[p][rdq_rd_ptr[p]]) &&
        ((np_req[p].kind == NP_CFGRD) == rdq_cfg[p][rdq_rd_ptr[p]]))
    else $error("port %0d request of ID %0d not in read order", p, np_req[p].id);
    c_mmio_np_owned :
    cover property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (rdq_count[p] > 1));

    // Segments never cross 256 bytes and carry legal byte enables
    a_mmio_seg_boundary :
    assert property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (np_req[p].kind == NP_MRD) |->
        (np_req[p].len != '0) && (np_req[p].len <= NP_LEN_W'(64)) &&
        ((7'(np_req[p].addr[7:2]) + np_req[p].len) <= 7'd64))
    else
      $error(
          "port %0d segment of %0d DWs at %h crosses 256 bytes",
          p,
          np_req[p].len,
          {
            np_req[p].addr, 2'b00
          }
      );
    c_mmio_seg_boundary :
    cover property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (np_req[p].kind == NP_MRD) &&
        !np_req[p].shape.rlast);

    a_mmio_seg_be :
    assert property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (np_req[p].kind == NP_MRD) |->
        (np_req[p].first_be != '0) && ((np_req[p].len == NP_LEN_W'(1)) ? (np_req[p].last_be == '0) :
        ((np_req[p].first_be inside {4'hf, 4'he, 4'hc, 4'h8}) &&
         (np_req[p].last_be inside {4'hf, 4'h7, 4'h3, 4'h1}))))
    else $error("port %0d segment byte enables %b %b", p, np_req[p].first_be, np_req[p].last_be);
    c_mmio_seg_be :
    cover property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (np_req[p].kind == NP_MRD) &&
        (np_req[p].len == NP_LEN_W'(1)) && (np_req[p].first_be != 4'hf));

    // Segments follow one another and the last one ends the read
    a_mmio_seg_order :
    assert property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (np_req[p].kind == NP_MRD) |->
        (np_req[p].addr == (rd_started[p] ? rd_next[p] : rdq_addr[p][rdq_rd_ptr[p]])) &&
        (np_req[p].shape.addr[7:2] == np_req[p].addr[7:2]) &&
        (np_req[p].shape.size == rdq_size[p][rdq_rd_ptr[p]]) &&
        (np_req[p].shape.rlast == (np_req[p].addr[11:2] + 10'(np_req[p].len) - 1'b1 ==
                                   rdq_end[p][rdq_rd_ptr[p]][11:2])))
    else $error("port %0d segment at %h out of sequence", p, {np_req[p].addr, 2'b00});
    c_mmio_seg_order :
    cover property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (np_req[p].kind == NP_MRD) &&
        rd_started[p] && np_req[p].shape.rlast);

    // Configuration requests name device 0 and one DW
    a_mmio_cfg_request :
    assert property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (np_req[p].kind != NP_MRD) |->
        (np_req[p].len == NP_LEN_W'(1)) && (np_req[p].last_be == '0) &&
        (np_req[p].bdf[15:8] == port_cfg[p].sec_bus) && (np_req[p].bdf[7:3] == '0) &&
        ((np_req[p].kind == NP_CFGWR) ||
         ((np_req[p].bdf == rdq_bdf[p][rdq_rd_ptr[p]]) &&
          (np_req[p].addr == rdq_addr[p][rdq_rd_ptr[p]]))))
    else $error("port %0d configuration request %p", p, np_req[p]);
    c_mmio_cfg_request :
    cover property (@(posedge clk) disable iff (!rst_n) np_fire[p] && (np_req[p].kind == NP_CFGRD));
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

  // Address slices hold at most two entries ahead of decode
  // The AW skid and the decode stage never hold three, because the skid takes no AW while
  // its second entry is full.
  a_mmio_aw_slice :
  assert property (@(posedge clk) disable iff (!rst_n) aw_undecoded <= 4'(SLICE_DEPTH))
  else $error("%0d AWs between the handshake and decode", aw_undecoded);
  c_mmio_aw_slice :
  cover property (@(posedge clk) disable iff (!rst_n) aw_undecoded == 4'(SLICE_DEPTH));

  a_mmio_ar_slice :
  assert property (@(posedge clk) disable iff (!rst_n) arq_count <= (ARQ_PTR_W + 1)'(SLICE_DEPTH + 1))
  else $error("%0d ARs between the handshake and their order entry", arq_count);
  c_mmio_ar_slice :
  cover property (@(posedge clk) disable iff (!rst_n) arq_count == (ARQ_PTR_W + 1)'(SLICE_DEPTH + 1));

  // AW of an ID at its limit waits
  a_mmio_aw_id_limit :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> id_count[awid] < B_DEPTH)
  else $error("AW of ID %0d accepted with %0d writes owed", awid, id_count[awid]);
  c_mmio_aw_id_limit :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready && (id_count[awid] < 2));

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
  // A configuration write takes the code of its completion, and a write that met containment
  // may carry the error response.
  a_mmio_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> (id_count[bid] != '0) && (id_any_code[bid][id_rd_ptr[bid]] ||
      (bresp == id_resp[bid][id_rd_ptr[bid]]) ||
      (id_contained[bid][id_rd_ptr[bid]] && (bresp == err_resp))))
  else $error("B for ID %0d out of order or with the wrong response", bid);
  c_mmio_b_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_fire && (bresp != AXI_OKAY) && (id_count[bid] > 1));

  // Dropped writes send no port beat
  c_mmio_w_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !head_forward);
  c_mmio_w_contained :
  cover property (@(posedge clk) disable iff (!rst_n)
      resp_valid && wq_forward[wq_dec_ptr] && contained[wq_port[wq_dec_ptr]]);

  // Read order entries hold until taken and follow AR order
  a_mmio_rdord_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ord_valid && !ord_ready |=>
      ord_valid && $stable(
      {ord_id, ord_local, ord_port, ord_len, ord_resp, ord_ones}
  ))
  else $error("read order entry changed before ready");
  c_mmio_rdord_stable :
  cover property (@(posedge clk) disable iff (!rst_n) ord_valid && !ord_ready);

  a_mmio_rdord_order :
  assert property (@(posedge clk) disable iff (!rst_n) ord_new |->
      (arq_count != '0) && (ord_id == arq_id[arq_rd_ptr]) && (ord_len == arq_len[arq_rd_ptr]))
  else $error("read order entry for ID %0d out of AR order", ord_id);
  c_mmio_rdord_order :
  cover property (@(posedge clk) disable iff (!rst_n) ord_new && (arq_count > 1));

  // Forward exactly the legal reads of ports that are not contained
  a_mmio_rdord_forward :
  assert property (@(posedge clk) disable iff (!rst_n) ord_new && !ord_local |->
      (arq_head.forward || arq_head.cfg) && (ord_port == arq_head.port) &&
      (ord_resp == AXI_OKAY) && !ord_ones)
  else $error("read of ID %0d forwarded to port %0d", ord_id, ord_port);
  c_mmio_rdord_forward :
  cover property (@(posedge clk) disable iff (!rst_n) ord_new && !ord_local && !arq_head.mem);

  // Answer the others here
  a_mmio_local_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ord_new && ord_local |->
      (!(arq_head.forward || arq_head.cfg) || arq_contained[arq_rd_ptr]) &&
      (ord_resp == (arq_head.hit ? err_resp : AXI_DECERR)) &&
      (ord_ones == (arq_head.hit && glb_cfg.err_all_ones)))
  else $error("read of ID %0d answered here with %0d", ord_id, ord_resp);
  c_mmio_local_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) ord_new && ord_local && !arq_head.hit);
  c_mmio_local_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      ord_new && ord_local && arq_head.hit && !glb_cfg.err_all_ones);
  c_mmio_local_ones :
  cover property (@(posedge clk) disable iff (!rst_n) ord_new && ord_local && ord_ones);

endmodule

bind odr_mmio odr_mmio_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_odr_mmio_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .awid      (host.awid),
    .awaddr    (host.awaddr),
    .awlen     (host.awlen),
    .awsize    (host.awsize),
    .awburst   (host.awburst),
    .awcache   (host.awcache),
    .awvalid   (host.awvalid),
    .awready   (host.awready),
    .wdata     (host.wdata),
    .wstrb     (host.wstrb),
    .wlast     (host.wlast),
    .wvalid    (host.wvalid),
    .wready    (host.wready),
    .bid       (host.bid),
    .bresp     (host.bresp),
    .bvalid    (host.bvalid),
    .bready    (host.bready),
    .arid      (host.arid),
    .araddr    (host.araddr),
    .arlen     (host.arlen),
    .arsize    (host.arsize),
    .arburst   (host.arburst),
    .arvalid   (host.arvalid),
    .arready   (host.arready),
    .resp_valid(resp_valid),
    .ord_valid (rdord.valid),
    .ord_ready (rdord.ready),
    .ord_id    (rdord.id),
    .ord_local (rdord.local_resp),
    .ord_port  (rdord.port),
    .ord_len   (rdord.len),
    .ord_resp  (rdord.resp),
    .ord_ones  (rdord.ones),
    .np_valid  (np_valid),
    .np_ready  (np_ready),
    .np_req    (np_req),
    .npq_count (npq_count),
    .contained (contained),
    .wr_valid  (wr_valid),
    .wr_ready  (wr_ready),
    .wr_beat   (wr_beat),
    .port_cfg  (port_cfg),
    .glb_cfg   (glb_cfg)
);
