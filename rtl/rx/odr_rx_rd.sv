// DMA read engine

module odr_rx_rd
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      link_up,
    input  logic                      contained,
    input  logic                      release_pulse,
    // Receive queue
    input  logic     [           1:0] np_push,
    input  rx_np_t   [           1:0] np_entry,
    input  logic                      np_stale,
    output logic     [           1:0] np_room,
    input  logic     [           1:0] np_drop,
    output logic                      np_release,
    // Upstream fence
    input  logic     [UP_FENCE_W-1:0] bresp_count,
    input  logic     [UP_FENCE_W-1:0] msi_count,
    // AXI read channels
    output logic                      ar_valid,
    input  logic                      ar_ready,
    output logic     [    ADDR_W-1:0] ar_addr,
    output logic     [ AXI_LEN_W-1:0] ar_len,
    input  logic                      r_valid,
    output logic                      r_ready,
    input  logic     [    DATA_W-1:0] r_data,
    input  logic     [           1:0] r_resp,
    input  logic                      r_last,
    // Requests and read data for CplD formation
    output logic                      job_push,
    output rx_job_t                   job,
    input  logic                      job_ready,
    output logic                      done_valid,
    output rx_done_t                  done,
    input  logic                      done_ready,
    input  logic                      buf_read,
    input  logic     [CBUF_PTR_W-1:0] buf_read_word,
    output logic                      buf_read_slot,
    output logic     [    LINE_W-1:0] buf_rdata,
    input  logic     [           6:0] buf_free,
    output logic                      idle,
    output logic                      err_axi_resp
);

  // Queue head
  logic                    head_valid;
  logic                    head_pop;
  rx_np_t                  head;

  // Read at the head of the return order
  logic   [CBUF_PTR_W-1:0] info_word;
  logic                    info_half;
  logic                    info_final;
  logic   [    PAGE_W-1:5] info_addr;
  logic                    read_return;
  logic                    plan_idle;
  logic                    head_wr_passed;
  logic                    head_msi_passed;

  // Receive queue
  odr_rx_rd_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_up        (link_up),
      .release_pulse  (release_pulse),
      .np_push        (np_push),
      .np_entry       (np_entry),
      .np_stale       (np_stale),
      .np_room        (np_room),
      .np_drop        (np_drop),
      .np_release     (np_release),
      .head_valid     (head_valid),
      .head_pop       (head_pop),
      .head           (head),
      .bresp_count    (bresp_count),
      .msi_count      (msi_count),
      .head_wr_passed (head_wr_passed),
      .head_msi_passed(head_msi_passed)
  );

  // Request splitter
  odr_rx_rd_plan u_plan (
      .clk            (clk),
      .rst_n          (rst_n),
      .contained      (contained),
      .release_pulse  (release_pulse),
      .head_valid     (head_valid),
      .head_pop       (head_pop),
      .head           (head),
      .head_wr_passed (head_wr_passed),
      .head_msi_passed(head_msi_passed),
      .bresp_count    (bresp_count),
      .msi_count      (msi_count),
      .ar_valid       (ar_valid),
      .ar_ready       (ar_ready),
      .ar_addr        (ar_addr),
      .ar_len         (ar_len),
      .job_push       (job_push),
      .job            (job),
      .job_ready      (job_ready),
      .buf_free       (buf_free),
      .info_word      (info_word),
      .info_half      (info_half),
      .info_final     (info_final),
      .info_addr      (info_addr),
      .read_return    (read_return),
      .idle           (plan_idle)
  );

  // Hold the drain until containment has emptied the queue
  // Every discarded request owes its rx_np_release pulse, and a release flushes the queue, so a
  // release while requests are still queued would lose their credits for good.
  assign idle = plan_idle && !head_valid;

  // Read data placement and completion buffer
  odr_rx_rd_place u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .contained    (contained),
      .release_pulse(release_pulse),
      .r_valid      (r_valid),
      .r_ready      (r_ready),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .r_last       (r_last),
      .info_word    (info_word),
      .info_half    (info_half),
      .info_final   (info_final),
      .info_addr    (info_addr),
      .read_return  (read_return),
      .done_valid   (done_valid),
      .done         (done),
      .done_ready   (done_ready),
      .buf_read     (buf_read),
      .buf_read_word(buf_read_word),
      .buf_read_slot(buf_read_slot),
      .buf_rdata    (buf_rdata),
      .err_axi_resp (err_axi_resp)
  );

endmodule
