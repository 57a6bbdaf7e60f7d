// Receive path types

package odr_rx_pkg;

  import odr_pkg::*;

  // Counts in DWs
  localparam int TLP_DW_W = 11;
  localparam int BEAT_DW_W = DW_IDX_W + 1;
  localparam int MAX_PAYLOAD_DWS = 1024;
  localparam int HALF_BEAT_DWS = DW_PER_BEAT / 2;

  // Write engine queues and counters
  localparam int W_DEPTH = 4;
  localparam int AW_DEPTH = 4;
  localparam int OUTSTANDING_W = $clog2(DMA_WR_OUTSTANDING + 1);
  localparam int FENCE_W = 16;

  // AXI attributes of DMA writes
  localparam logic [2:0] DMA_SIZE = 3'd5;
  localparam logic [3:0] DMA_CACHE = 4'b0011;

  // AtomicOp request types
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;

  typedef enum logic [2:0] {
    RX_KIND_MWR,
    RX_KIND_NP,
    RX_KIND_CPL,
    RX_KIND_MSG,
    RX_KIND_BAD
  } rx_kind_e;

  // Decoded header
  typedef struct packed {
    rx_kind_e            kind;
    logic                np_type;
    logic                malformed;
    logic                poisoned;
    logic                msi_hit;
    logic                zero_length;
    logic                td;
    logic                hdr_4dw;
    logic [TLP_DW_W-1:0] length_dws;
    logic [TLP_DW_W-1:0] payload_dws;
    logic [TLP_DW_W-1:0] tlp_dws;
    logic [ADDR_W-1:2]   addr;
    logic [3:0]          first_be;
    logic [3:0]          last_be;
  } rx_hdr_t;

  // Placement of one DMA write on the AXI lanes
  typedef struct packed {
    logic [ADDR_W-1:2]    addr;
    logic [AXI_LEN_W-1:0] awlen;
    logic [DW_IDX_W-1:0]  shift;
    logic [DW_IDX_W-1:0]  first_lane;
    logic [DW_IDX_W-1:0]  last_lane;
    logic                 late_start;
    logic [3:0]           first_be;
    logic [3:0]           last_be;
  } rx_wr_t;

  // Parsed beat for the write engine
  typedef struct packed {
    logic [DATA_W-1:0]    data;
    logic                 old_wr;
    logic [BEAT_DW_W-1:0] old_count;
    logic                 old_end;
    logic                 new_wr;
    logic [BEAT_DW_W-1:0] new_count;
    logic                 new_end;
    rx_wr_t               wr;
  } rx_beat_t;

  // Error events, one-cycle pulses
  typedef struct packed {
    // One beat can end a malformed TLP and start another
    logic malformed_old;
    logic malformed_new;
    logic poisoned;
    logic axi_resp;
  } rx_err_t;

endpackage
