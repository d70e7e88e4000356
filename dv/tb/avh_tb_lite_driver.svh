// AXI4-Lite register driver
class avh_tb_lite_driver;
  virtual avh_tb_lite_if vif;
  int unsigned           timeout = 1000;
  bit                    busy;
  int                    last_wait;  // cycles to the address handshake of the last access

  function new(virtual avh_tb_lite_if vif);
    this.vif = vif;
  endfunction

  task idle();
    vif.req <= '0;
  endtask

  // Starts at once: a call right after a clock edge presents VALID in the next cycle
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, output bit ok);
    bit aw_done;
    bit w_done;
    int cycles;
    ok = 0;
    if (busy) tb_error("register driver: overlapping accesses");
    busy = 1;
    vif.req.aw.addr <= addr;
    vif.req.aw.prot <= '0;
    vif.req.aw_valid <= 1'b1;
    vif.req.w.data <= data;
    vif.req.w.strb <= strb;
    vif.req.w_valid <= 1'b1;
    vif.req.b_ready <= 1'b1;
    aw_done = 0;
    w_done = 0;
    cycles = 0;
    last_wait = -1;
    while (1) begin
      @(posedge vif.clk);
      cycles++;
      if (!vif.rst_n) begin
        vif.req <= '0;
        busy = 0;
        return;
      end
      if (!aw_done && vif.rsp.aw_ready === 1'b1) begin
        aw_done = 1;
        last_wait = cycles;
        vif.req.aw_valid <= 1'b0;
      end
      if (!w_done && vif.rsp.w_ready === 1'b1) begin
        w_done = 1;
        vif.req.w_valid <= 1'b0;
      end
      if (vif.rsp.b_valid === 1'b1) begin
        if (!(aw_done && w_done)) tb_error($sformatf("register write %h: B before AW and W were taken", addr));
        if (vif.rsp.b_resp != TbRespOkay)
          tb_error($sformatf("register write %h: BRESP %0d, expected OKAY", addr, vif.rsp.b_resp));
        vif.req.b_ready <= 1'b0;
        ok = 1;
        break;
      end
      if (cycles > timeout) begin
        tb_error($sformatf("register write %h: no response in %0d cycles", addr, timeout));
        vif.req <= '0;
        break;
      end
    end
    busy = 0;
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit ok);
    bit ar_done;
    int cycles;
    ok = 0;
    data = '0;
    if (busy) tb_error("register driver: overlapping accesses");
    busy = 1;
    vif.req.ar.addr <= addr;
    vif.req.ar.prot <= '0;
    vif.req.ar_valid <= 1'b1;
    vif.req.r_ready <= 1'b1;
    ar_done = 0;
    cycles = 0;
    last_wait = -1;
    while (1) begin
      @(posedge vif.clk);
      cycles++;
      if (!vif.rst_n) begin
        vif.req <= '0;
        busy = 0;
        return;
      end
      if (!ar_done && vif.rsp.ar_ready === 1'b1) begin
        ar_done = 1;
        last_wait = cycles;
        vif.req.ar_valid <= 1'b0;
      end
      if (vif.rsp.r_valid === 1'b1) begin
        if (!ar_done) tb_error($sformatf("register read %h: R before AR was taken", addr));
        if (vif.rsp.r_resp != TbRespOkay)
          tb_error($sformatf("register read %h: RRESP %0d, expected OKAY", addr, vif.rsp.r_resp));
        data = vif.rsp.r_data;
        vif.req.r_ready <= 1'b0;
        ok = 1;
        break;
      end
      if (cycles > timeout) begin
        tb_error($sformatf("register read %h: no response in %0d cycles", addr, timeout));
        vif.req <= '0;
        break;
      end
    end
    busy = 0;
  endtask
endclass
