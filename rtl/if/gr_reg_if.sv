// Register access, one request per cycle, read data one cycle later

interface gr_reg_if;
  logic        req;
  logic        write;
  logic [11:0] addr;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        rvalid;
  logic [31:0] rdata;

  modport host(
      output req,
      output write,
      output addr,
      output wdata,
      output wstrb,
      input rvalid,
      input rdata
  );
  modport regs(
      input req,
      input write,
      input addr,
      input wdata,
      input wstrb,
      output rvalid,
      output rdata
  );
endinterface
