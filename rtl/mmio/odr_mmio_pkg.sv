// MMIO target constants

package odr_mmio_pkg;

  import odr_pkg::*;

  // Address pages of 4 KB
  localparam int PAGE_OFF_W = 12;
  localparam int PAGE_W = ADDR_W - PAGE_OFF_W;

  // Response queues
  localparam int B_DEPTH = 4;
  localparam int B_SLOT_W = $clog2(B_DEPTH);
  localparam int B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam int FENCE_SEQ_W = $clog2(AXI_IDS * B_DEPTH);

  // Decoded commands, and beats in flight per port
  localparam int CMD_DEPTH = 4;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Non-posted requests waiting per port
  localparam int NPQ_DEPTH = 4;

  // Read segments of 256 bytes
  localparam int SEG_OFF_W = 8;

  // Doorbell region, counted in DWs from DB_BASE
  localparam int DB_STRIDE_MIN = 2;
  localparam int DB_STRIDE_MAX = 12;
  localparam int DB_SHIFT_MAX = DB_STRIDE_MAX - DB_STRIDE_MIN;
  localparam int DB_SHIFT_W = $clog2(DB_SHIFT_MAX + 1);
  localparam int DB_OFFSET_W = DB_IDX_W + DB_SHIFT_MAX;
  localparam int DB_PAGE_W = DB_OFFSET_W - (PAGE_OFF_W - 2);
  localparam int DB_LIMIT_W = DB_CNT_W + DB_SHIFT_MAX;

  // Decoded write command
  // The port goes beside the struct, because its width depends on the number of ports.
  typedef struct packed {
    logic                    forward;
    logic                    cfg;
    logic [15:0]             bdf;
    logic [PAGE_W-1:0]       page;
    logic [PAGE_OFF_W-1:0]   offset;
    logic [2:0]              size;
    logic [AXI_LEN_W-1:0]    len;
    logic                    combine;
    logic                    barrier;
    logic [AXI_ID_W-1:0]     id;
    logic [B_SLOT_W-1:0]     slot;
    logic                    db_hit;
    logic [DB_PAGE_W-1:0]    db_page;
    logic [DB_LIMIT_W-1:0]   db_limit;
    logic [DB_SHIFT_MAX-1:0] db_align;
    logic [DB_SHIFT_W-1:0]   db_shift;
  } wr_cmd_t;

  // Beat to one port buffer
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]      data;
    logic [STRB_W-1:0]      strb;
    logic                   first;
    logic                   last;
    logic                   combine;
    logic                   barrier;
    logic                   db_touch;
    logic                   db_full;
    logic [DB_IDX_W-1:0]    db_index;
  } wr_beat_t;

  // Request to one port's completion tracker
  typedef struct packed {
    np_kind_e                 kind;
    logic [ADDR_W-1:2]        addr;
    logic [15:0]              bdf;
    logic [NP_LEN_W-1:0]      len;
    logic [3:0]               first_be;
    logic [3:0]               last_be;
    logic [31:0]              wdata;
    logic [AXI_ID_W-1:0]      id;
    logic [HOST_B_SLOT_W-1:0] b_slot;
    rd_shape_t                shape;
  } np_req_t;

endpackage
