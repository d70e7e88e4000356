// Self-checking test of the FIFO, skid buffer, register slice, arbiter and RAM wrappers.
module tb_common;

  localparam int unsigned FifoDepth = 5;
  localparam int unsigned DataW = 16;
  localparam int unsigned ArbN = 5;
  localparam int unsigned Cycles = 4000;
  localparam int unsigned WatchdogCycles = 50000;

  typedef logic [DataW-1:0] data_t;

  logic clk;
  logic rst_n;
  int unsigned seed = 1;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_common: watchdog after %0d cycles, seed %0d", cycle, seed);
      $fatal;
    end
  end

  task automatic fail(input string what);
    $error("tb_common: seed %0d cycle %0d: %s", seed, cycle, what);
    $fatal;
  endtask

  // RESET SYNCHRONIZER
  logic rst_sync_n;

  avh_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // FIFO
  logic                            fifo_flush = 1'b0;
  logic                            fifo_in_valid = 1'b0;
  data_t                           fifo_in_data = '0;
  logic                            fifo_in_ready;
  logic                            fifo_out_valid;
  data_t                           fifo_out_data;
  logic                            fifo_out_ready = 1'b0;
  logic  [$clog2(FifoDepth+1)-1:0] fifo_count;

  avh_fifo #(
      .T    (data_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (fifo_in_valid),
      .in_data  (fifo_in_data),
      .in_ready (fifo_in_ready),
      .out_valid(fifo_out_valid),
      .out_data (fifo_out_data),
      .out_ready(fifo_out_ready),
      .count    (fifo_count)
  );

  // Power-of-two depth on the same stimulus
  localparam int unsigned Fifo2Depth = 4;

  logic                             fifo2_in_ready;
  logic                             fifo2_out_valid;
  data_t                            fifo2_out_data;
  logic  [$clog2(Fifo2Depth+1)-1:0] fifo2_count;

  avh_fifo #(
      .T    (data_t),
      .Depth(Fifo2Depth)
  ) u_fifo2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (fifo_flush),
      .in_valid (fifo_in_valid),
      .in_data  (fifo_in_data),
      .in_ready (fifo2_in_ready),
      .out_valid(fifo2_out_valid),
      .out_data (fifo2_out_data),
      .out_ready(fifo_out_ready),
      .count    (fifo2_count)
  );

  // SKID BUFFER
  logic  skid_flush = 1'b0;
  logic  skid_in_valid = 1'b0;
  data_t skid_in_data = '0;
  logic  skid_in_ready;
  logic  skid_out_valid;
  data_t skid_out_data;
  logic  skid_out_ready = 1'b0;

  avh_skid #(
      .T(data_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (skid_flush),
      .in_valid (skid_in_valid),
      .in_data  (skid_in_data),
      .in_ready (skid_in_ready),
      .out_valid(skid_out_valid),
      .out_data (skid_out_data),
      .out_ready(skid_out_ready)
  );

  // REGISTER SLICE
  logic  slice_in_valid = 1'b0;
  data_t slice_in_data = '0;
  logic  slice_in_ready;
  logic  slice_out_valid;
  data_t slice_out_data;
  logic  slice_out_ready = 1'b0;
  logic  slice_empty;

  avh_reg_slice #(
      .T(data_t)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid),
      .in_data  (slice_in_data),
      .in_ready (slice_in_ready),
      .out_valid(slice_out_valid),
      .out_data (slice_out_data),
      .out_ready(slice_out_ready),
      .empty    (slice_empty)
  );

  // ARBITER
  logic [ArbN-1:0] arb_req = '0;
  logic [ArbN-1:0] arb_grant;
  logic            arb_advance = 1'b0;

  avh_rr_arb #(
      .N(ArbN)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .grant  (arb_grant),
      .advance(arb_advance)
  );

  // ONE-PORT RAMS: wide macro, banked narrow macro, flops
  localparam int unsigned WideDepth = 64;
  localparam int unsigned WideWidth = 256;
  localparam int unsigned NarrowDepth = 1024;
  localparam int unsigned NarrowWidth = 64;
  localparam int unsigned SmallDepth = 16;
  localparam int unsigned SmallWidth = 40;

  typedef logic [$clog2(WideDepth)-1:0] wide_addr_t;
  typedef logic [$clog2(NarrowDepth)-1:0] narrow_addr_t;
  typedef logic [$clog2(SmallDepth)-1:0] small_addr_t;

  logic                           wide_en = 1'b0;
  logic                           wide_we = 1'b0;
  logic [  $clog2(WideDepth)-1:0] wide_addr = '0;
  logic [          WideWidth-1:0] wide_wdata = '0;
  logic [          WideWidth-1:0] wide_rdata;
  logic                           narrow_en = 1'b0;
  logic                           narrow_we = 1'b0;
  logic [$clog2(NarrowDepth)-1:0] narrow_addr = '0;
  logic [        NarrowWidth-1:0] narrow_wdata = '0;
  logic [        NarrowWidth-1:0] narrow_rdata;
  logic                           small_en = 1'b0;
  logic                           small_we = 1'b0;
  logic [ $clog2(SmallDepth)-1:0] small_addr = '0;
  logic [         SmallWidth-1:0] small_wdata = '0;
  logic [         SmallWidth-1:0] small_rdata;

  avh_ram_1p #(
      .Depth(WideDepth),
      .Width(WideWidth)
  ) u_ram_wide (
      .clk  (clk),
      .en   (wide_en),
      .we   (wide_we),
      .addr (wide_addr),
      .wdata(wide_wdata),
      .rdata(wide_rdata)
  );

  avh_ram_1p #(
      .Depth(NarrowDepth),
      .Width(NarrowWidth)
  ) u_ram_narrow (
      .clk  (clk),
      .en   (narrow_en),
      .we   (narrow_we),
      .addr (narrow_addr),
      .wdata(narrow_wdata),
      .rdata(narrow_rdata)
  );

  avh_ram_1p #(
      .Depth(SmallDepth),
      .Width(SmallWidth)
  ) u_ram_small (
      .clk  (clk),
      .en   (small_en),
      .we   (small_we),
      .addr (small_addr),
      .wdata(small_wdata),
      .rdata(small_rdata)
  );

  // TWO-PORT RAMS: regfile macros, flops
  localparam int unsigned RegDepth = 128;
  localparam int unsigned RegWidth = 128;
  localparam int unsigned TinyDepth = 8;
  localparam int unsigned TinyWidth = 24;

  typedef logic [$clog2(RegDepth)-1:0] reg_addr_t;
  typedef logic [$clog2(TinyDepth)-1:0] tiny_addr_t;

  logic                         reg_re = 1'b0;
  logic [ $clog2(RegDepth)-1:0] reg_raddr = '0;
  logic [         RegWidth-1:0] reg_rdata;
  logic                         reg_we = 1'b0;
  logic [ $clog2(RegDepth)-1:0] reg_waddr = '0;
  logic [         RegWidth-1:0] reg_wdata = '0;
  logic                         tiny_re = 1'b0;
  logic [$clog2(TinyDepth)-1:0] tiny_raddr = '0;
  logic [        TinyWidth-1:0] tiny_rdata;
  logic                         tiny_we = 1'b0;
  logic [$clog2(TinyDepth)-1:0] tiny_waddr = '0;
  logic [        TinyWidth-1:0] tiny_wdata = '0;

  avh_ram_1r1w #(
      .Depth(RegDepth),
      .Width(RegWidth)
  ) u_ram_reg (
      .clk  (clk),
      .re   (reg_re),
      .raddr(reg_raddr),
      .rdata(reg_rdata),
      .we   (reg_we),
      .waddr(reg_waddr),
      .wdata(reg_wdata)
  );

  avh_ram_1r1w #(
      .Depth(TinyDepth),
      .Width(TinyWidth)
  ) u_ram_tiny (
      .clk  (clk),
      .re   (tiny_re),
      .raddr(tiny_raddr),
      .rdata(tiny_rdata),
      .we   (tiny_we),
      .waddr(tiny_waddr),
      .wdata(tiny_wdata)
  );

  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int unsigned b = 0; b < 256; b += 32) begin
      word[b+:32] = $urandom;
    end
    return word;
  endfunction

  // FIFO TEST
  task automatic test_fifo();
    data_t       model          [$];
    data_t       model2         [$];
    data_t       next_data = '0;
    int unsigned popped = 0;
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(negedge clk);
      if (fifo_out_valid !== (unsigned'(model.size()) != 0)) fail("fifo out_valid");
      if (fifo_in_ready !== (unsigned'(model.size()) < FifoDepth)) fail("fifo in_ready");
      if (32'(fifo_count) != unsigned'(model.size()))
        fail($sformatf("fifo count %0d, model %0d", fifo_count, unsigned'(model.size())));
      if (fifo_out_valid && fifo_out_data !== model[0]) begin
        fail($sformatf("fifo data %h, expected %h", fifo_out_data, model[0]));
      end
      if (fifo2_out_valid !== (unsigned'(model2.size()) != 0)) fail("fifo2 out_valid");
      if (fifo2_in_ready !== (unsigned'(model2.size()) < Fifo2Depth)) fail("fifo2 in_ready");
      if (32'(fifo2_count) != unsigned'(model2.size())) fail("fifo2 count");
      if (fifo2_out_valid && fifo2_out_data !== model2[0]) fail("fifo2 data");
      fifo_flush     = ($urandom_range(199) == 0);
      fifo_in_valid  = ($urandom_range(3) != 0);
      fifo_in_data   = next_data;
      fifo_out_ready = (i < Cycles / 2) ? ($urandom_range(3) == 0) : ($urandom_range(3) != 0);
      @(posedge clk);
      if (fifo_flush) begin
        model.delete();
        model2.delete();
      end else begin
        if (fifo2_out_valid && fifo_out_ready) void'(model2.pop_front());
        if (fifo_in_valid && fifo2_in_ready) model2.push_back(fifo_in_data);
        if (fifo_out_valid && fifo_out_ready) begin
          void'(model.pop_front());
          popped++;
        end
        if (fifo_in_valid && fifo_in_ready) begin
          model.push_back(fifo_in_data);
          next_data++;
        end
      end
    end
    @(negedge clk);
    fifo_in_valid  = 1'b0;
    fifo_out_ready = 1'b0;
    fifo_flush     = 1'b0;
    if (popped < Cycles / 4) fail($sformatf("fifo moved only %0d words", popped));
  endtask

  // SKID TEST (also checks full throughput)
  task automatic test_skid();
    data_t       model          [$];
    data_t       next_data = '0;
    int unsigned streak = 0;
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(negedge clk);
      if (skid_out_valid !== (unsigned'(model.size()) != 0)) fail("skid out_valid");
      if (skid_in_ready !== (unsigned'(model.size()) < 2)) fail("skid in_ready");
      if (skid_out_valid && skid_out_data !== model[0]) begin
        fail($sformatf("skid data %h, expected %h", skid_out_data, model[0]));
      end
      skid_flush     = (i % 500 >= 250) && ($urandom_range(99) == 0);
      skid_in_valid  = (i % 500 < 250) ? 1'b1 : ($urandom_range(1) == 0);
      skid_in_data   = next_data;
      skid_out_ready = (i % 500 < 250) ? (i % 500 > 20) : ($urandom_range(1) == 0);
      @(posedge clk);
      if (skid_flush) begin
        model.delete();
      end else begin
        if (skid_out_valid && skid_out_ready) void'(model.pop_front());
        if (skid_in_valid && skid_in_ready) begin
          model.push_back(skid_in_data);
          next_data++;
        end
      end
      streak = (skid_in_valid && skid_in_ready && skid_out_valid && skid_out_ready) ?
          streak + 1 : 0;
      if (i % 500 == 249 && streak < 200) fail("skid lost throughput");
    end
    @(negedge clk);
    skid_in_valid  = 1'b0;
    skid_out_ready = 1'b0;
    skid_flush     = 1'b0;
  endtask

  // REGISTER SLICE TEST (also checks full throughput)
  task automatic test_slice();
    data_t       model          [$];
    data_t       next_data = '0;
    int unsigned streak = 0;
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(negedge clk);
      if (slice_out_valid !== (unsigned'(model.size()) != 0)) fail("slice out_valid");
      if (slice_in_ready !== (unsigned'(model.size()) < 2)) fail("slice in_ready");
      if (slice_empty !== (model.size() == 0)) fail("slice empty");
      if (slice_out_valid && slice_out_data !== model[0]) begin
        fail($sformatf("slice data %h, expected %h", slice_out_data, model[0]));
      end
      slice_in_valid  = (i % 500 < 250) ? 1'b1 : ($urandom_range(1) == 0);
      slice_in_data   = slice_in_valid ? next_data : data_t'($urandom);
      slice_out_ready = (i % 500 < 250) ? (i % 500 > 20) : ($urandom_range(1) == 0);
      @(posedge clk);
      if (slice_out_valid && slice_out_ready) void'(model.pop_front());
      if (slice_in_valid && slice_in_ready) begin
        model.push_back(slice_in_data);
        next_data++;
      end
      streak = (slice_in_valid && slice_in_ready && slice_out_valid && slice_out_ready) ?
          streak + 1 : 0;
      if (i % 500 == 249 && streak < 200) fail("slice lost throughput");
    end
    @(negedge clk);
    slice_in_valid  = 1'b0;
    slice_out_ready = 1'b1;
    repeat (2) @(negedge clk);
    if (!slice_empty) fail("slice not empty after draining");
    slice_out_ready = 1'b0;
  endtask

  // ARBITER TEST against a pointer model
  task automatic test_arb();
    int unsigned pointer = 0;
    int unsigned grants[ArbN];
    logic [ArbN-1:0] expected;
    foreach (grants[i]) grants[i] = 0;
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(negedge clk);
      arb_req     = (i < Cycles / 2) ? ArbN'($urandom) : '1;
      arb_advance = ($urandom_range(3) != 0);
      #0;
      expected = '0;
      for (int unsigned k = 0; k < ArbN; k++) begin
        if (arb_req[(pointer+k)%ArbN]) begin
          expected[(pointer+k)%ArbN] = 1'b1;
          break;
        end
      end
      #0;
      if (arb_grant !== expected) begin
        fail($sformatf("arb req %b grant %b, expected %b", arb_req, arb_grant, expected));
      end
      @(posedge clk);
      if (arb_advance && expected != '0) begin
        for (int unsigned k = 0; k < ArbN; k++) begin
          if (expected[k]) begin
            pointer = (k + 1) % ArbN;
            grants[k]++;
          end
        end
      end
    end
    @(negedge clk);
    arb_req     = '0;
    arb_advance = 1'b0;
    foreach (grants[i]) begin
      if (grants[i] < Cycles / (4 * ArbN)) fail($sformatf("arb requester %0d starved", i));
    end
  endtask

  // ONE-PORT RAM TEST: random reads and writes; a read checks words written before
  task automatic test_ram_1p();
    logic [WideWidth-1:0] wide_model[wide_addr_t];
    logic [NarrowWidth-1:0] narrow_model[narrow_addr_t];
    logic [SmallWidth-1:0] small_model[small_addr_t];
    logic [WideWidth-1:0] wide_expect;
    logic [NarrowWidth-1:0] narrow_expect;
    logic [SmallWidth-1:0] small_expect;
    bit wide_check = 0;
    bit narrow_check = 0;
    bit small_check = 0;
    int unsigned checks = 0;
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(negedge clk);
      // A read result holds until the next access, since a write cycle replaces a macro's read data
      if (wide_check && wide_rdata !== wide_expect) fail("ram 64x256 read");
      if (narrow_check && narrow_rdata !== narrow_expect) fail("ram 1024x64 read");
      if (small_check && small_rdata !== small_expect) fail("ram 16x40 read");
      wide_en      = ($urandom_range(3) != 0);
      wide_we      = ($urandom_range(1) == 0);
      wide_addr    = wide_addr_t'($urandom);
      wide_wdata   = random_word();
      narrow_en    = ($urandom_range(3) != 0);
      narrow_we    = (i < Cycles / 4) ? 1'b1 : ($urandom_range(1) == 0);
      narrow_addr  = narrow_addr_t'($urandom);
      narrow_wdata = {$urandom, $urandom};
      small_en     = ($urandom_range(3) != 0);
      small_we     = ($urandom_range(1) == 0);
      small_addr   = small_addr_t'($urandom);
      small_wdata  = SmallWidth'({$urandom, $urandom});
      @(posedge clk);
      if (wide_en && wide_we) begin
        wide_model[wide_addr] = wide_wdata;
        wide_check = 0;
      end
      if (wide_en && !wide_we) begin
        wide_check = wide_model.exists(wide_addr);
        if (wide_check) wide_expect = wide_model[wide_addr];
        checks += 32'(wide_check);
      end
      if (narrow_en && narrow_we) begin
        narrow_model[narrow_addr] = narrow_wdata;
        narrow_check = 0;
      end
      if (narrow_en && !narrow_we) begin
        narrow_check = narrow_model.exists(narrow_addr);
        if (narrow_check) narrow_expect = narrow_model[narrow_addr];
        checks += 32'(narrow_check);
      end
      if (small_en && small_we) begin
        small_model[small_addr] = small_wdata;
        small_check = 0;
      end
      if (small_en && !small_we) begin
        small_check = small_model.exists(small_addr);
        if (small_check) small_expect = small_model[small_addr];
        checks += 32'(small_check);
      end
    end
    @(negedge clk);
    wide_en   = 1'b0;
    narrow_en = 1'b0;
    small_en  = 1'b0;
    if (checks < Cycles / 2) fail($sformatf("ram 1p checked only %0d reads", checks));
  endtask

  // TWO-PORT RAM TEST: never reads the address written in the same cycle
  task automatic test_ram_1r1w();
    logic [RegWidth-1:0] reg_model[reg_addr_t];
    logic [TinyWidth-1:0] tiny_model[tiny_addr_t];
    logic [RegWidth-1:0] reg_expect;
    logic [TinyWidth-1:0] tiny_expect;
    bit reg_check = 0;
    bit tiny_check = 0;
    int unsigned checks = 0;
    for (int unsigned i = 0; i < Cycles; i++) begin
      @(negedge clk);
      if (reg_check && reg_rdata !== reg_expect) fail("ram 128x128 read");
      if (tiny_check && tiny_rdata !== tiny_expect) fail("ram 8x24 read");
      reg_we    = ($urandom_range(1) == 0);
      reg_waddr = reg_addr_t'($urandom);
      reg_wdata = {$urandom, $urandom, $urandom, $urandom};
      reg_re    = ($urandom_range(1) == 0);
      reg_raddr = reg_addr_t'($urandom);
      if (reg_we && reg_re && reg_raddr == reg_waddr) reg_raddr++;
      tiny_we    = ($urandom_range(1) == 0);
      tiny_waddr = tiny_addr_t'($urandom);
      tiny_wdata = TinyWidth'($urandom);
      tiny_re    = ($urandom_range(1) == 0);
      tiny_raddr = tiny_addr_t'($urandom);
      if (tiny_we && tiny_re && tiny_raddr == tiny_waddr) tiny_raddr++;
      @(posedge clk);
      reg_check  = reg_re && reg_model.exists(reg_raddr);
      tiny_check = tiny_re && tiny_model.exists(tiny_raddr);
      if (reg_check) reg_expect = reg_model[reg_raddr];
      if (tiny_check) tiny_expect = tiny_model[tiny_raddr];
      checks += 32'(reg_check) + 32'(tiny_check);
      if (reg_we) reg_model[reg_waddr] = reg_wdata;
      if (tiny_we) tiny_model[tiny_waddr] = tiny_wdata;
    end
    @(negedge clk);
    reg_re  = 1'b0;
    reg_we  = 1'b0;
    tiny_re = 1'b0;
    tiny_we = 1'b0;
    if (checks < Cycles / 2) fail($sformatf("ram 1r1w checked only %0d reads", checks));
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(int'(seed)));
    rst_n = 1'b1;
    #0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (rst_sync_n !== 1'b0) fail("reset sync released during reset");
    slice_in_valid = 1'b1;
    @(negedge clk);
    if (slice_in_ready !== 1'b0 || slice_out_valid !== 1'b0) fail("slice handshake in reset");
    rst_n = 1'b1;
    if (slice_in_ready !== 1'b0) fail("slice ready before the first edge after reset");
    slice_in_valid = 1'b0;
    @(negedge clk);
    if (slice_in_ready !== 1'b1) fail("slice ready low after the first edge after reset");
    if (rst_sync_n !== 1'b0) fail("reset sync released after one edge");
    @(negedge clk);
    if (rst_sync_n !== 1'b1) fail("reset sync not released after two edges");
    test_fifo();
    test_skid();
    test_slice();
    test_arb();
    test_ram_1p();
    test_ram_1r1w();
    @(posedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (rst_sync_n !== 1'b0) fail("reset sync assert not asynchronous");
    $display("PASS tb_common");
    $finish;
  end

endmodule
