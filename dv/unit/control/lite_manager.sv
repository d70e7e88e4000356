// AXI4-Lite manager for the register testbenches, on a virtual interface.

interface lite_bus (
    input logic clk
);
  avh_pkg::avh_lite_req_t req;
  avh_pkg::avh_lite_rsp_t rsp;
endinterface

// Failure reports of the register testbenches. Checks live in a class so the
// simulator compiles them once instead of at every call site.
class tb_report;
  static int unsigned seed = 1;
  static string test = "";

  static function void fail(string what);
    $error("seed %0d, test %s: %s", seed, test, what);
    $fatal(1, "testbench check failed");
  endfunction

  static function void check_eq(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    end
  endfunction
endclass

// Drives and samples at the falling edge only, so every handshake seen there
// takes place at the next rising edge.
class lite_manager;
  virtual lite_bus bus;
  string name;
  int unsigned timeout = 50;

  function new(virtual lite_bus bus, string name);
    this.bus  = bus;
    this.name = name;
  endfunction

  function void fail(string what);
    tb_report::fail($sformatf("%s: %s", name, what));
  endfunction

  task tick(int unsigned n = 1);
    repeat (n) @(negedge bus.clk);
  endtask

  task idle();
    bus.req = '0;
  endtask

  // Address and data go out together or either one first, after a random lag
  task write(logic [avh_pkg::LiteAddrW-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    int unsigned order;
    int unsigned lag;
    int unsigned guard;
    bit aw_done;
    bit w_done;
    bit aw_take;
    bit w_take;

    order = $urandom_range(0, 2);
    lag = $urandom_range(0, 3);
    aw_done = 1'b0;
    w_done = 1'b0;
    if (order != 2) begin
      bus.req.aw_valid = 1'b1;
      bus.req.aw.addr  = addr;
      bus.req.aw.prot  = 3'($urandom);
    end
    if (order != 1) begin
      bus.req.w_valid = 1'b1;
      bus.req.w.data  = data;
      bus.req.w.strb  = strb;
    end
    guard = 0;
    while (!(aw_done && w_done)) begin
      aw_take = bus.req.aw_valid && bus.rsp.aw_ready;
      w_take  = bus.req.w_valid && bus.rsp.w_ready;
      if (bus.rsp.b_valid) fail($sformatf("write response before write 0x%03h was taken", addr));
      tick();
      if (aw_take) begin
        aw_done = 1'b1;
        bus.req.aw_valid = 1'b0;
        bus.req.aw.addr = 12'($urandom);
      end
      if (w_take) begin
        w_done = 1'b1;
        bus.req.w_valid = 1'b0;
        bus.req.w.data = $urandom;
      end
      if (lag > 0) begin
        lag--;
      end else if (order == 1 && !w_done && !bus.req.w_valid) begin
        bus.req.w_valid = 1'b1;
        bus.req.w.data  = data;
        bus.req.w.strb  = strb;
      end else if (order == 2 && !aw_done && !bus.req.aw_valid) begin
        bus.req.aw_valid = 1'b1;
        bus.req.aw.addr  = addr;
      end
      guard++;
      if (guard > timeout) fail($sformatf("write to 0x%03h never taken", addr));
    end

    guard = 0;
    forever begin
      bus.req.b_ready = $urandom_range(0, 2) != 0;
      if (bus.rsp.b_valid && bus.req.b_ready) begin
        if (bus.rsp.b_resp != avh_pkg::AxiRespOkay) begin
          fail($sformatf("BRESP %0d for write 0x%03h", bus.rsp.b_resp, addr));
        end
        tick();
        bus.req.b_ready = 1'b0;
        break;
      end
      tick();
      guard++;
      if (guard > timeout) fail($sformatf("no write response for 0x%03h", addr));
    end
  endtask

  task read(logic [avh_pkg::LiteAddrW-1:0] addr, output logic [31:0] data);
    int unsigned guard;
    bit taken;

    bus.req.ar_valid = 1'b1;
    bus.req.ar.addr = addr;
    bus.req.ar.prot = 3'($urandom);
    guard = 0;
    taken = 1'b0;
    while (!taken) begin
      taken = bus.rsp.ar_ready;
      if (bus.rsp.r_valid) fail($sformatf("read data before read 0x%03h was taken", addr));
      tick();
      guard++;
      if (guard > timeout) fail($sformatf("read of 0x%03h never taken", addr));
    end
    bus.req.ar_valid = 1'b0;
    bus.req.ar.addr = 12'($urandom);

    guard = 0;
    forever begin
      bus.req.r_ready = $urandom_range(0, 2) != 0;
      if (bus.rsp.r_valid && bus.req.r_ready) begin
        if (bus.rsp.r_resp != avh_pkg::AxiRespOkay) begin
          fail($sformatf("RRESP %0d for read 0x%03h", bus.rsp.r_resp, addr));
        end
        data = bus.rsp.r_data;
        tick();
        bus.req.r_ready = 1'b0;
        break;
      end
      tick();
      guard++;
      if (guard > timeout) fail($sformatf("no read data for 0x%03h", addr));
    end
  endtask
endclass
