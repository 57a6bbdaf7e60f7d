// Single-port RAM wrapper

module odr_spram #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 512,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef ODR_ASAP7
  localparam int MACRO_W = 256;
  localparam int FLOP_BITS_MAX = 4096;
  localparam int COLUMNS = WIDTH / MACRO_W;
  localparam bit LARGE = (DEPTH * WIDTH > FLOP_BITS_MAX);
  localparam bit USE_MACRO = LARGE && (WIDTH % MACRO_W == 0) && ((DEPTH == 64) || (DEPTH == 256));

  // Refuse a large array that no macro fits
  if (LARGE && !USE_MACRO) begin : g_no_macro
    $error(
        "odr_spram: no ASAP7 macro fits %0d x %0d, which would be built from flops", DEPTH, WIDTH
    );
  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef ODR_ASAP7
    // Columns of ASAP7 fakeram, one 256-bit slice each
    for (genvar c = 0; c < COLUMNS; c++) begin : g_col
      if (DEPTH == 64) begin : g_d64
        fakeram7_64x256 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (rdata[c*MACRO_W+:MACRO_W])
        );
      end else begin : g_d256
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (rdata[c*MACRO_W+:MACRO_W])
        );
      end
    end
`endif
  end else begin : g_flops
    // Behavioural array, read data registered
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem[addr] <= wdata;
      end
      if (ce && !we) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
