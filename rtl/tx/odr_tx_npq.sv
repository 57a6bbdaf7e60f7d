// Non-posted request queue

module odr_tx_npq
  import odr_pkg::*;
  import odr_tx_pkg::*;
#(
    parameter int SEQ_W = 5,
    parameter int DEPTH = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic     [         15:0] requester_id,
    input  logic     [    SEQ_W-1:0] sent,
    input  logic     [  DRAIN_W-1:0] done_count,
    input  logic     [  DRAIN_W-1:0] held_lines,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  np_kind_e                 in_kind,
    input  logic     [   ADDR_W-1:2] in_addr,
    input  logic     [         15:0] in_bdf,
    input  logic     [ NP_LEN_W-1:0] in_len,
    input  logic     [          3:0] in_first_be,
    input  logic     [          3:0] in_last_be,
    input  logic     [         31:0] in_wdata,
    input  logic     [          7:0] in_tag,
    input  logic     [    SEQ_W-1:0] in_stamp,
    input  logic                     in_reached,
    output logic     [FC_DATA_W-1:0] credit_need,
    input  logic                     credit_ok,
    output logic                     waiting,
    output logic                     req_valid,
    input  logic                     req_take,
    output tx_beat_t                 req
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    np_kind_e            kind;
    logic [ADDR_W-1:2]   addr;
    logic [15:0]         bdf;
    logic [NP_LEN_W-1:0] len;
    logic [3:0]          first_be;
    logic [3:0]          last_be;
    logic [31:0]         wdata;
    logic [7:0]          tag;
    logic [SEQ_W-1:0]    stamp;
  } np_entry_t;

  np_entry_t                        mem          [DEPTH];
  logic         [  DEPTH-1:0]       reached;
  logic         [  PTR_W-1:0]       wr_ptr;
  logic         [  PTR_W-1:0]       rd_ptr;
  logic         [  CNT_W-1:0]       count;
  logic                             push;
  logic                             pop;
  np_entry_t                        in_entry;
  np_entry_t                        top;

  logic                             head_valid;
  logic                             head_load;
  logic                             head_reached;
  logic                             head_marked;
  logic                             head_done;
  logic                             head_drained;
  logic         [DRAIN_W-1:0]       head_target;
  logic         [DRAIN_W-1:0]       head_left;
  logic         [  SEQ_W-1:0]       head_stamp;
  logic                             head_hdr4;
  logic         [        3:0][31:0] head_dws;
  logic         [        7:0]       head_tag;
  tlp_dw0_t                         dw0;
  tlp_req_dw1_t                     dw1;
  tlp_cfg_dw2_t                     cfg_dw2;
  logic         [        3:0][31:0] dws;
  logic                             hdr4;

  // The stamp is reached once sent is at or past it, within half the sequence range
  function automatic logic at_stamp(input logic [SEQ_W-1:0] stamp, input logic [SEQ_W-1:0] now);
    logic [SEQ_W-1:0] ahead;
    ahead = now - stamp;
    return !ahead[SEQ_W-1];
  endfunction

  // Queue of requests behind the head register
  assign in_ready  = (count != CNT_W'(DEPTH)) || flush;
  assign push      = in_valid && in_ready && !flush;
  assign head_load = !head_valid || req_take;
  assign pop       = (count != '0) && head_load && !flush;
  assign top       = mem[rd_ptr];

  always_comb begin
    in_entry = '{
        kind: in_kind,
        addr: in_addr,
        bdf: in_bdf,
        len: in_len,
        first_be: in_first_be,
        last_be: in_last_be,
        wdata: in_wdata,
        tag: in_tag,
        stamp: in_stamp
    };
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= in_entry;
    end
  end

  // Track the stamp of every queued request, because sent can run far past an old stamp
  // while the request waits and the compare only holds within half the range. A request
  // arrives with the flag its forwarding queue kept for the same reason.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reached <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && (wr_ptr == PTR_W'(i))) begin
          reached[i] <= in_reached || at_stamp(in_stamp, sent);
        end else if (!reached[i]) begin
          reached[i] <= at_stamp(mem[i].stamp, sent);
        end
      end
    end
  end

  // Header of the request at the top of the queue
  always_comb begin
    hdr4    = (top.kind == NP_MRD) && (top.addr[ADDR_W-1:32] != '0);

    dw0     = '0;
    dw0.typ = (top.kind == NP_MRD) ? TYPE_MEM : TYPE_CFG0;
    if (top.kind == NP_CFGWR) begin
      dw0.fmt = FMT_3DW_DATA;
    end else begin
      dw0.fmt = hdr4 ? FMT_4DW_NODATA : FMT_3DW_NODATA;
    end
    dw0.length       = (top.kind == NP_MRD) ? 10'(top.len) : 10'd1;

    dw1              = '0;
    dw1.requester_id = requester_id;
    dw1.tag          = top.tag;
    dw1.first_be     = top.first_be;
    dw1.last_be      = (dw0.length == 10'd1) ? 4'b0000 : top.last_be;

    cfg_dw2          = '0;
    cfg_dw2.bus      = top.bdf[15:8];
    cfg_dw2.dev      = top.bdf[7:3];
    cfg_dw2.func     = top.bdf[2:0];
    cfg_dw2.ext_reg  = top.addr[11:8];
    cfg_dw2.reg_num  = top.addr[7:2];

    dws[0]           = dw0;
    dws[1]           = dw1;
    if (top.kind != NP_MRD) begin
      dws[2] = cfg_dw2;
      dws[3] = (top.kind == NP_CFGWR) ? top.wdata : '0;
    end else if (hdr4) begin
      dws[2] = top.addr[ADDR_W-1:32];
      dws[3] = {top.addr[31:2], 2'b00};
    end else begin
      dws[2] = {top.addr[31:2], 2'b00};
      dws[3] = '0;
    end
  end

  // Head register
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid   <= 1'b0;
      head_reached <= 1'b0;
    end else if (head_load) begin
      head_valid   <= (count != '0);
      head_reached <= reached[rd_ptr] || at_stamp(top.stamp, sent);
    end else begin
      head_reached <= head_reached || at_stamp(head_stamp, sent);
    end
  end

  always_ff @(posedge clk) begin
    if (head_load && (count != '0)) begin
      head_stamp  <= top.stamp;
      head_hdr4   <= hdr4 || (top.kind == NP_CFGWR);
      head_dws    <= dws;
      head_tag    <= top.tag;
      credit_need <= FC_DATA_W'(top.kind == NP_CFGWR);
    end
  end

  // Posted lines that the unit has already taken from the buffer count in sent but may still be
  // queued here, so once the stamp is reached wait until every line held at that point is done
  assign head_left = done_count - head_target;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || head_load) begin
      head_marked <= 1'b0;
    end else if (head_reached && !head_marked) begin
      head_marked <= 1'b1;
      head_target <= done_count + held_lines;
    end
  end

  // Keep the lines counted once done, because posted lines go on while the head waits for
  // credit and the gap to the target is only valid within half its range
  assign head_drained = head_done || (head_marked && !head_left[DRAIN_W-1]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || head_load) begin
      head_done <= 1'b0;
    end else begin
      head_done <= head_drained;
    end
  end

  // Grant only on an evaluation made after the last take, so a stale credit test never
  // grants twice on one credit
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= head_valid && !req_take && head_drained && credit_ok;
    end
  end

  always_comb begin
    req.data        = '0;
    req.data[127:0] = head_dws;
    req.sop         = 1'b1;
    req.eop         = 1'b1;
    req.eop_dw      = head_hdr4 ? DW_IDX_W'(3) : DW_IDX_W'(2);
    req.src         = SRC_NP;
    req.need        = credit_need;
    req.lines       = '0;
    req.tag         = head_tag;
    req.evt         = '0;
    req.evt.np_req  = 1'b1;
  end

  assign waiting = head_valid || (count != '0);

endmodule
