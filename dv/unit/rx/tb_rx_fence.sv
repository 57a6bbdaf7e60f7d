// Upstream fence testbench

module tb_rx_fence
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  contained,
    input  logic                  release_pulse,
    input  logic [UP_FENCE_W-1:0] bresp_count,
    input  logic [UP_FENCE_W-1:0] msi_count_in,
    // MSI-X queue
    input  logic                  msi_push,
    input  logic [    ADDR_W-1:2] msi_push_addr,
    input  logic [          31:0] msi_push_data,
    input  logic [UP_FENCE_W-1:0] msi_push_fence,
    output logic                  msi_room,
    output logic                  msi_valid,
    input  logic                  msi_ready,
    output logic [    ADDR_W-1:0] msi_addr,
    output logic [          31:0] msi_data,
    output logic [UP_FENCE_W-1:0] msi_count,
    // Read engine
    input  logic                  np_push,
    input  logic [    ADDR_W-1:2] np_addr,
    input  logic [           9:0] np_length,
    input  logic [           7:0] np_tag,
    input  logic [UP_FENCE_W-1:0] np_wr_fence,
    input  logic [UP_FENCE_W-1:0] np_msi_fence,
    output logic                  np_room,
    output logic                  ar_valid,
    input  logic                  ar_ready,
    output logic [    ADDR_W-1:0] ar_addr,
    output logic [ AXI_LEN_W-1:0] ar_len
);

  odr_msi_if msi_if ();

  rx_msi_t  [1:0] msi_entry;
  logic     [1:0] msi_room_both;
  rx_np_t   [1:0] np_entry;
  logic     [1:0] np_room_both;

  // Outputs the tests do not watch
  // verilator lint_off PINCONNECTEMPTY
  // verilator lint_off UNUSEDSIGNAL
  rx_job_t        job;
  rx_done_t       done;

  // MSI-X queue
  always_comb begin
    msi_entry = '0;
    msi_entry[0] = '{addr: msi_push_addr, data: msi_push_data, wr_fence: msi_push_fence};
  end

  assign msi_room = msi_room_both[0];
  assign msi_valid = msi_if.valid;
  assign msi_if.ready = msi_ready;
  assign msi_addr = msi_if.addr;
  assign msi_data = msi_if.data;

  odr_rx_msi u_msi (
      .clk          (clk),
      .rst_n        (rst_n),
      .contained    (contained),
      .release_pulse(release_pulse),
      .push         ({1'b0, msi_push}),
      .entry        (msi_entry),
      .room         (msi_room_both),
      .bresp_count  (bresp_count),
      .msi_count    (msi_count),
      .idle         (),
      .msi          (msi_if)
  );

  // Read engine, with the read data held back
  always_comb begin
    np_entry = '0;
    np_entry[0] = '{
        unsup: 1'b0,
        addr: np_addr,
        length: np_length,
        first_be: 4'hF,
        last_be: (np_length == 10'd1) ? 4'h0 : 4'hF,
        requester_id: 16'h0200,
        tag: np_tag,
        tc: 3'd0,
        attr: 3'd0,
        wr_fence: np_wr_fence,
        msi_fence: np_msi_fence
    };
  end

  assign np_room = np_room_both[0];

  odr_rx_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (1'b1),
      .contained    (contained),
      .release_pulse(release_pulse),
      .np_push      ({1'b0, np_push}),
      .np_entry     (np_entry),
      .np_stale     (1'b0),
      .np_room      (np_room_both),
      .np_drop      (2'b00),
      .np_release   (),
      .bresp_count  (bresp_count),
      .msi_count    (msi_count_in),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .r_valid      (1'b0),
      .r_ready      (),
      .r_data       ('0),
      .r_resp       (2'b00),
      .r_last       (1'b0),
      .job_push     (),
      .job          (job),
      .job_ready    (1'b1),
      .done_valid   (),
      .done         (done),
      .done_ready   (1'b1),
      .buf_read     (1'b0),
      .buf_read_word('0),
      .buf_read_slot(),
      .buf_rdata    (),
      .buf_free     (7'd0),
      .idle         (),
      .err_axi_resp ()
  );

  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on PINCONNECTEMPTY

endmodule
