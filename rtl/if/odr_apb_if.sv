// APB4 register access

interface odr_apb_if;

  import odr_pkg::*;

  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  modport master(output paddr, psel, penable, pwrite, pwdata, pstrb, input prdata, pready, pslverr);
  modport slave(input paddr, psel, penable, pwrite, pwdata, pstrb, output prdata, pready, pslverr);

endinterface
