// Transmit unit types

package odr_tx_pkg;

  import odr_pkg::*;

  localparam int POS_W = $clog2(LINE_DWS);
  localparam int LEN_W = 11;
  localparam int DW_ADDR_W = ADDR_W - 2;
  localparam int HDR_DWS = 4;
  localparam int MPS_CODE_MAX = 5;
  localparam int RUN_LINES_W = 7;
  localparam int SOURCES = 3;
  localparam int DRAIN_W = 8;

  // Transmit sources, also the arbiter request order
  typedef enum logic [1:0] {
    SRC_P   = 2'd0,
    SRC_NP  = 2'd1,
    SRC_CPL = 2'd2
  } tx_src_e;

  // One committed line after scanning its byte enables
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]         addr;
    logic [LINE_ADDR_W-1:0]         addr_next;
    logic [LINE_BYTES-1:0]          be;
    logic                           db;
    logic [LINE_DWS-1:0][POS_W-1:0] run_end;
    logic [LINE_DWS-1:0]            run_open;
    logic [LINE_DWS-1:0][POS_W:0]   run_next;
    logic [POS_W-1:0]               first_start;
    logic                           cont_ok;
    logic [POS_W-1:0]               cont_end;
    logic                           cont_open;
    logic [POS_W:0]                 cont_next;
  } tx_line_t;

  // Planned posted TLP
  typedef struct packed {
    logic [DW_ADDR_W-1:0]   addr;
    logic [3:0]             first_be;
    logic [3:0]             last_be;
    logic [LEN_W-1:0]       len;
    logic [POS_W-1:0]       start;
    logic                   line_last;
    logic [RUN_LINES_W-1:0] lines;
    logic                   db;
  } tx_prec_t;

  // TLP request to the formation stage
  typedef struct packed {
    logic [HDR_DWS-1:0][31:0] hdr;
    logic                     hdr4;
    logic [POS_W-1:0]         start;
    logic [LEN_W-1:0]         len;
    logic                     line_last;
    logic [RUN_LINES_W-1:0]   lines;
    logic [FC_DATA_W-1:0]     need;
    tx_evt_t                  evt;
  } tx_req_t;

  // One beat on its way to the transmit stream, with what the stream end needs to account for it
  typedef struct packed {
    logic [DATA_W-1:0]      data;
    logic                   sop;
    logic                   eop;
    logic [DW_IDX_W-1:0]    eop_dw;
    tx_src_e                src;
    logic [FC_DATA_W-1:0]   need;
    logic [RUN_LINES_W-1:0] lines;
    logic [7:0]             tag;
    tx_evt_t                evt;
  } tx_beat_t;

endpackage
