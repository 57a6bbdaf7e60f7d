// Configuration write responses

module odr_cpl_wdone
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           err_all_ones,
    // Tag table
    input  tag_state_e                     state          [TAGS],
    input  np_kind_e                       kind           [TAGS],
    input  logic       [     AXI_ID_W-1:0] id             [TAGS],
    input  logic       [HOST_B_SLOT_W-1:0] b_slot         [TAGS],
    input  logic       [         TAGS-1:0] failed,
    // Tag returned by the read-out in this cycle
    input  logic                           read_free_valid,
    // Tag returned by the response
    output logic                           free_valid,
    output logic       [        TAG_W-1:0] free_slot,
    // Response to the MMIO target
    output logic                           wdone_valid,
    output logic       [     AXI_ID_W-1:0] wdone_id,
    output logic       [HOST_B_SLOT_W-1:0] wdone_slot,
    output logic       [              1:0] wdone_resp
);

  logic [ TAGS-1:0] wd_pend;
  logic             wd_any;
  logic [TAG_W-1:0] wd_pick;
  logic             wd_valid_q;
  logic [TAG_W-1:0] wd_idx_q;
  logic             wd_go;
  logic [      1:0] err_resp;

  assign err_resp = err_all_ones ? AXI_OKAY : AXI_SLVERR;

  // Pick one finished configuration write per cycle
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      wd_pend[t] = (state[t] == TAG_READY) && (kind[t] == NP_CFGWR) &&
          !(wd_valid_q && (wd_idx_q == TAG_W'(t)));
    end
    wd_any  = |wd_pend;
    wd_pick = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (wd_pend[t]) begin
        wd_pick = TAG_W'(t);
      end
    end
  end

  // Give way to a tag returned by the read-out
  assign wd_go = wd_valid_q && !read_free_valid;
  assign free_valid = wd_go;
  assign free_slot = wd_idx_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wd_valid_q  <= 1'b0;
      wdone_valid <= 1'b0;
    end else begin
      if (!wd_valid_q || wd_go) begin
        wd_valid_q <= wd_any;
      end
      wdone_valid <= wd_go;
    end
  end

  always_ff @(posedge clk) begin
    if (!wd_valid_q || wd_go) begin
      wd_idx_q <= wd_pick;
    end
    if (wd_go) begin
      wdone_id   <= id[wd_idx_q];
      wdone_slot <= b_slot[wd_idx_q];
      wdone_resp <= failed[wd_idx_q] ? err_resp : AXI_OKAY;
    end
  end

endmodule
