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

  // Read engine and completion buffer
  localparam int NP_CNT_W = $clog2(RX_NP_DEPTH + 1);
  localparam int CBUF_WORDS = 256;
  localparam int CBUF_PTR_W = $clog2(CBUF_WORDS);
  localparam int CBUF_CNT_W = CBUF_PTR_W + 1;
  localparam int RD_OUT_W = $clog2(DMA_RD_OUTSTANDING + 1);
  // Keep a request for every read that can be outstanding, because a request of up to 256 bytes
  // takes exactly one read and its entry stays until its CplDs are formed.
  localparam int JOB_DEPTH = DMA_RD_OUTSTANDING;
  localparam int MSI_DEPTH = 4;
  localparam int CPLIN_HDR_DEPTH = 4;
  localparam int CPLIN_DATA_DEPTH = 4;
  localparam int PAGE_W = 12;
  localparam int BYTES_W = PAGE_W + 1;
  localparam int REQ_WORDS_W = BYTES_W - LINE_OFF_W;
  localparam int READ_BLOCK_W = 8;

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

  // Outcome of a received TLP, settled when the TLP ends
  typedef enum logic [3:0] {
    RX_CLS_DROP,
    RX_CLS_WRITE,
    RX_CLS_CPL,
    RX_CLS_MSI,
    RX_CLS_POISONED,
    RX_CLS_ZERO,
    RX_CLS_MRD,
    RX_CLS_UNSUP,
    RX_CLS_MSG_COR,
    RX_CLS_MSG_NONFATAL,
    RX_CLS_MSG_FATAL,
    RX_CLS_MSG_OTHER,
    RX_CLS_BAD
  } rx_cls_e;

  // Decoded header
  typedef struct packed {
    rx_kind_e            kind;
    logic                mrd;
    logic [7:0]          msg_code;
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
    logic                 new_cpl;
    rx_wr_t               wr;
  } rx_beat_t;

  // Non-posted request in the receive queue
  typedef struct packed {
    logic                  unsup;
    logic [ADDR_W-1:2]     addr;
    logic [9:0]            length;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
    logic [15:0]           requester_id;
    logic [7:0]            tag;
    logic [2:0]            tc;
    logic [2:0]            attr;
    logic [UP_FENCE_W-1:0] wr_fence;
    logic [UP_FENCE_W-1:0] msi_fence;
  } rx_np_t;

  // MSI-X write waiting for its fence
  typedef struct packed {
    logic [ADDR_W-1:2]     addr;
    logic [31:0]           data;
    logic [UP_FENCE_W-1:0] wr_fence;
  } rx_msi_t;

  // Completion header for the tracker
  typedef struct packed {
    logic                  no_data;
    cpl_hdr_t              hdr;
    logic [3:0][31:0]      raw;
    logic [UP_FENCE_W-1:0] wr_fence;
    logic [UP_FENCE_W-1:0] msi_fence;
    logic                  waiting;
  } rx_cplin_t;

  // Request handed from the read engine to CplD formation
  typedef struct packed {
    logic                  unsup;
    logic                  zero;
    logic [PAGE_W-1:0]     start;
    logic [BYTES_W-1:0]    bytes;
    logic [CBUF_PTR_W-1:0] first_word;
    logic [15:0]           requester_id;
    logic [7:0]            tag;
    logic [2:0]            tc;
    logic [2:0]            attr;
  } rx_job_t;

  // Read data of one request fully in the buffer
  typedef struct packed {
    logic              err;
    logic [PAGE_W-1:0] err_addr;
  } rx_done_t;

  // One completion as the former sees it
  typedef struct packed {
    logic        has_data;
    logic [2:0]  status;
    logic [11:0] byte_count;
    logic [6:0]  lower_addr;
    logic [10:0] length;
    logic [7:0]  halves;
    logic [2:0]  start_lane;
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [2:0]  tc;
    logic [2:0]  attr;
  } rx_cpl_fmt_t;

  // The buffer words of one completion
  typedef struct packed {
    logic [CBUF_PTR_W-1:0]  first_word;
    logic                   first_half;
    logic                   last_half;
    logic [REQ_WORDS_W-1:0] words;
  } rx_cpl_read_t;

  // Classify a decoded header outside containment
  // Only the kind, message code and the flags are read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic rx_cls_e rx_classify(input rx_hdr_t decoded);
    // verilator lint_on UNUSEDSIGNAL
    rx_cls_e cls;
    cls = RX_CLS_BAD;
    if (!decoded.malformed) begin
      case (decoded.kind)
        RX_KIND_MWR: begin
          if (decoded.poisoned) begin
            cls = RX_CLS_POISONED;
          end else if (decoded.zero_length) begin
            cls = RX_CLS_ZERO;
          end else if (decoded.msi_hit) begin
            cls = RX_CLS_MSI;
          end else begin
            cls = RX_CLS_WRITE;
          end
        end
        RX_KIND_NP:  cls = decoded.mrd ? RX_CLS_MRD : RX_CLS_UNSUP;
        RX_KIND_CPL: cls = RX_CLS_CPL;
        RX_KIND_MSG: begin
          case (decoded.msg_code)
            MSG_ERR_COR:      cls = RX_CLS_MSG_COR;
            MSG_ERR_NONFATAL: cls = RX_CLS_MSG_NONFATAL;
            MSG_ERR_FATAL:    cls = RX_CLS_MSG_FATAL;
            default:          cls = RX_CLS_MSG_OTHER;
          endcase
        end
        default:     cls = RX_CLS_BAD;
      endcase
    end
    return cls;
  endfunction

  // Error codes raised by a TLP of this class that ends with the right length
  function automatic logic [ERR_TYPES-1:0] rx_cls_events(input rx_cls_e cls);
    logic [ERR_TYPES-1:0] evt;
    evt = '0;
    case (cls)
      RX_CLS_POISONED:     evt[ERR_POISONED] = 1'b1;
      RX_CLS_UNSUP:        evt[ERR_UNSUP_REQ] = 1'b1;
      RX_CLS_MSG_COR:      evt[ERR_MSG_COR] = 1'b1;
      RX_CLS_MSG_NONFATAL: evt[ERR_MSG_NONFATAL] = 1'b1;
      RX_CLS_MSG_FATAL:    evt[ERR_MSG_FATAL] = 1'b1;
      RX_CLS_MSG_OTHER:    evt[ERR_MSG_DROPPED] = 1'b1;
      default:             evt = '0;
    endcase
    return evt;
  endfunction

endpackage
