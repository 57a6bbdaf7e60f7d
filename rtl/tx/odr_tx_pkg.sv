// Transmit unit types

package odr_tx_pkg;

  import odr_pkg::*;

  localparam int POS_W = $clog2(LINE_DWS);
  localparam int LEN_W = 11;
  localparam int DW_ADDR_W = ADDR_W - 2;
  localparam int HDR_DWS = 4;
  localparam int MPS_CODE_MAX = 5;
  localparam int RUN_LINES_W = 7;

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
    tx_evt_t                  evt;
  } tx_req_t;

endpackage
