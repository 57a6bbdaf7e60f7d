// AXI4 with the signals this block uses

interface odr_axi_if #(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 64,
    parameter int DATA_W = 256
);

  localparam int STRB_W = DATA_W / 8;

  // Write address
  logic [  ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [       7:0] awlen;
  logic [       2:0] awsize;
  logic [       1:0] awburst;
  logic [       3:0] awcache;
  logic              awvalid;
  logic              awready;

  // Write data
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic              wlast;
  logic              wvalid;
  logic              wready;

  // Write response
  logic [  ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic              bvalid;
  logic              bready;

  // Read address
  logic [  ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [       7:0] arlen;
  logic [       2:0] arsize;
  logic [       1:0] arburst;
  logic [       3:0] arcache;
  logic              arvalid;
  logic              arready;

  // Read data
  logic [  ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;

  modport master(
      output awid, awaddr, awlen, awsize, awburst, awcache, awvalid,
      input awready,
      output wdata, wstrb, wlast, wvalid,
      input wready,
      input bid, bresp, bvalid,
      output bready,
      output arid, araddr, arlen, arsize, arburst, arcache, arvalid,
      input arready,
      input rid, rdata, rresp, rlast, rvalid,
      output rready
  );

  modport slave(
      input awid, awaddr, awlen, awsize, awburst, awcache, awvalid,
      output awready,
      input wdata, wstrb, wlast, wvalid,
      output wready,
      output bid, bresp, bvalid,
      input bready,
      input arid, araddr, arlen, arsize, arburst, arcache, arvalid,
      output arready,
      output rid, rdata, rresp, rlast, rvalid,
      input rready
  );

  // Host slave that watches the R handshake, which the read return drives
  modport slave_wa(
      input awid, awaddr, awlen, awsize, awburst, awcache, awvalid,
      output awready,
      input wdata, wstrb, wlast, wvalid,
      output wready,
      output bid, bresp, bvalid,
      input bready,
      input arid, araddr, arlen, arsize, arburst, arcache, arvalid,
      output arready,
      input rid, rlast, rvalid, rready
  );

  modport slave_r(output rid, rdata, rresp, rlast, rvalid, input rready);

endinterface
