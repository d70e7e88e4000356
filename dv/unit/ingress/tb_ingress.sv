// Self-checking unit test of the ingress against a reference hash and batch model.
module tb_ingress;
  import avh_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned Episodes = 80;
  localparam int unsigned MaxOpenBatches = 16;
  localparam int unsigned LaneBytes = 16;

  // HASH REFERENCE (plain 64-bit arithmetic)
  localparam logic [63:0] RefMul1 = 64'hff51afd7ed558ccd;
  localparam logic [63:0] RefMul2 = 64'hc4ceb9fe1a85ec53;
  localparam int unsigned Vectors = 8;
  localparam logic [63:0] VectorKey[Vectors] = '{
      64'h0000000000000000,
      64'h0000000000000001,
      64'h0000000000000002,
      64'h000000000000002a,
      64'h0123456789abcdef,
      64'h8000000000000000,
      64'hdeadbeefcafef00d,
      64'hffffffffffffffff
  };
  localparam logic [63:0] VectorHash[Vectors] = '{
      64'h0000000000000000,
      64'hb456bcfc34c2cb2c,
      64'h3abf2a20650683e7,
      64'h810879608e4259cc,
      64'h87cbfbfe89022cea,
      64'h8f780810af31a493,
      64'h97242897596c395d,
      64'h64b5720b4b825f21
  };

  function automatic logic [63:0] ref_hash(input logic [63:0] key);
    logic [63:0] h;
    h = key;
    h = h ^ (h >> 33);
    h = h * RefMul1;
    h = h ^ (h >> 33);
    h = h * RefMul2;
    h = h ^ (h >> 33);
    return h;
  endfunction

  typedef struct {
    logic [Lanes-1:0] valid;
    logic [63:0]      key[Lanes];
    logic [63:0]      payload[Lanes];
    logic             last;
    logic [TagW-1:0]  tag;
    int unsigned      epoch;
  } exp_beat_t;

  typedef struct {int unsigned due;} close_t;

  // CLOCK, RESET, WATCHDOG
  logic        clk;
  logic        rst_n;
  int unsigned seed = 1;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_ingress: watchdog after %0d cycles, seed %0d", cycle, seed);
      $fatal;
    end
  end

  task automatic fail(input string what);
    $error("tb_ingress: seed %0d cycle %0d: %s", seed, cycle, what);
    $fatal;
  endtask

  // DUT
  logic      [    StreamW-1:0] s_axis_tdata;
  logic      [StreamKeepW-1:0] s_axis_tkeep;
  logic                        s_axis_tlast;
  logic                        s_axis_tvalid;
  logic                        s_axis_tready;
  avh_ctrl_t                   ctrl;
  avh_ctrl_t                   ctrl_next;
  logic                        batch_closed;
  logic                        out_valid;
  avh_beat_t                   out_beat;
  logic                        out_ready;
  logic                        mid_batch;
  logic      [         TagW:0] open_batches;
  logic                        empty;
  logic      [            2:0] accepted;
  logic      [            2:0] stream_errors;

  avh_ingress #(
      .Cfg(AvhCfgDefault)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .ctrl         (ctrl),
      .ctrl_next    (ctrl_next),
      .batch_closed (batch_closed),
      .out_valid    (out_valid),
      .out_beat     (out_beat),
      .out_ready    (out_ready),
      .mid_batch    (mid_batch),
      .open_batches (open_batches),
      .empty        (empty),
      .accepted     (accepted),
      .stream_errors(stream_errors)
  );

  // Control's ctrl register: the sequences below drive its next state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
    end else begin
      ctrl <= ctrl_next;
    end
  end

  // STIMULUS KNOBS (percentages)
  int unsigned            p_valid = 0;
  int unsigned            p_ready = 100;
  int unsigned            p_last = 10;
  int unsigned            p_absent = 10;
  int unsigned            p_mixed = 5;
  int unsigned            p_directed = 0;  // beats that carry the hash test vectors
  int unsigned            p_no_tuple = 5;  // beats with every lane absent or mixed
  int unsigned            close_delay = 4;
  bit                     close_enable = 1'b1;
  bit                     spurious_close = 1'b0;

  // REFERENCE MODEL STATE
  exp_beat_t              expected                                                      [$];
  close_t                 closes                                                        [$];
  bit                     m_live;
  bit                     m_mid;
  int unsigned            m_open;
  logic        [TagW-1:0] m_tag;
  int unsigned            epoch;
  int unsigned            m_accepted_prev;
  int unsigned            m_errors_prev;
  bit                     taken;
  bit                     took_prev;  // a beat was kept in the previous cycle
  bit                     bare_prev;  // ... with no tuple and no tlast, outside a batch
  int unsigned            boundary_offered;
  int unsigned            boundary_taken;
  bit                     out_pending;
  avh_beat_t              out_prev;

  // COVERAGE COUNTS
  int unsigned            cov_beats_out;
  int unsigned            cov_mixed;
  int unsigned            cov_bare_close;
  int unsigned            cov_empty_drop;
  int unsigned            cov_hold16;
  int unsigned            cov_boundary_take;
  int unsigned            cov_boundary_done;
  int unsigned            cov_discard_take;
  int unsigned            cov_stop_drain;
  int unsigned            cov_spurious;
  int unsigned            cov_back_pressure;
  int unsigned            cov_vectors;
  int unsigned            cov_edge_boundary;
  int unsigned            cov_edge_stop;

  function automatic int unsigned roll();
    return $urandom_range(99);
  endfunction

  // SOURCE: new beat at the falling edge unless one is waiting
  function automatic logic [LaneBytes-1:0] lane_keep_random();
    int unsigned r;
    logic [LaneBytes-1:0] keep;
    r = roll();
    if (r < p_absent) return '0;
    if (r < p_absent + p_mixed) begin
      keep = LaneBytes'($urandom);
      if (keep == '0 || keep == '1) keep = 16'h00f0;
      return keep;
    end
    return '1;
  endfunction

  int unsigned vector_index;
  bit          no_tuple;

  initial begin
    forever begin
      @(negedge clk);
      if (!s_axis_tvalid || taken) begin
        s_axis_tvalid = (roll() < p_valid);
        s_axis_tlast = (roll() < p_last);
        no_tuple = (roll() < p_no_tuple);
        for (int unsigned i = 0; i < Lanes; i++) begin
          s_axis_tkeep[i*LaneBytes+:LaneBytes] = lane_keep_random();
          s_axis_tdata[i*TupleW+:TupleW] = {$urandom, $urandom, $urandom, $urandom};
          if (no_tuple && s_axis_tkeep[i*LaneBytes+:LaneBytes] == '1) begin
            s_axis_tkeep[i*LaneBytes+:LaneBytes] = '0;
          end
          if (!no_tuple && roll() < p_directed) begin
            s_axis_tkeep[i*LaneBytes+:LaneBytes] = '1;
            s_axis_tdata[i*TupleW+:KeyW] = VectorKey[vector_index];
            vector_index = (vector_index + 1) % Vectors;
          end
        end
      end
      taken = 1'b0;
    end
  end

  // SINK AND COLLECTOR MODEL
  initial begin
    forever begin
      @(negedge clk);
      out_ready    = (roll() < p_ready);
      batch_closed = 1'b0;
      if (spurious_close && m_open == 0 && roll() < 20) begin
        batch_closed = 1'b1;
        cov_spurious++;
      end else if (close_enable && closes.size() != 0 && closes[0].due <= cycle) begin
        batch_closed = 1'b1;
        void'(closes.pop_front());
      end
    end
  end

  // CHECKS AND MODEL UPDATE AT THE RISING EDGE
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        if (s_axis_tready !== 1'b0) fail("s_axis_tready high in reset");
        if (out_valid !== 1'b0) fail("out_valid high in reset");
        m_live          = 1'b0;
        took_prev       = 1'b0;
        m_mid           = 1'b0;
        m_open          = 0;
        m_tag           = '0;
        m_accepted_prev = 0;
        m_errors_prev   = 0;
        out_pending     = 1'b0;
        expected.delete();
        closes.delete();
        epoch++;
      end else begin
        check_input();
        check_output();
        m_live = 1'b1;
      end
    end
  end

  task automatic check_input();
    bit                      handshake;
    bit                      clear;
    bit                      opens;
    int unsigned             present;
    int unsigned             mixed;
    logic        [Lanes-1:0] lane_present;
    exp_beat_t               beat;

    handshake = s_axis_tvalid && s_axis_tready;
    if (handshake) taken = 1'b1;

    // Tuple counts appear one cycle after the handshake
    if (32'(accepted) != m_accepted_prev) begin
      fail($sformatf("accepted %0d, expected %0d", accepted, m_accepted_prev));
    end
    if (32'(stream_errors) != m_errors_prev) begin
      fail($sformatf("stream_errors %0d, expected %0d", stream_errors, m_errors_prev));
    end
    m_accepted_prev = 0;
    m_errors_prev   = 0;

    // Acceptance rules
    if (s_axis_tready && !m_live) fail("s_axis_tready in the first cycle after reset");
    if (s_axis_tready && !ctrl.discard) begin
      if (ctrl.stop || ctrl.phase_start) fail("s_axis_tready during stop or phase start");
      if (!ctrl.accept && !ctrl.boundary) fail("s_axis_tready without accept");
      if (ctrl.boundary && !m_mid) fail("s_axis_tready in boundary outside a batch");
      if (!m_mid && m_open >= MaxOpenBatches) fail("s_axis_tready would open a 17th batch");
    end
    if (ctrl.discard && m_live && !s_axis_tready) fail("s_axis_tready low in discard");

    // tready is decided a cycle ahead, without the tlast of the beat just taken
    if (s_axis_tready && !ctrl.discard && took_prev) begin
      if (ctrl.boundary) fail("s_axis_tready in boundary right after a handshake");
      if (m_open >= MaxOpenBatches || (bare_prev && m_open >= MaxOpenBatches - 1)) begin
        fail($sformatf("s_axis_tready right after a handshake with %0d batches open", m_open));
      end
    end
    if (ctrl.boundary && !ctrl.discard && m_mid && s_axis_tvalid) boundary_offered++;
    if (handshake && ctrl.boundary && !ctrl.discard) boundary_taken++;
    if (handshake && !ctrl.discard && !ctrl.boundary && ctrl_next.boundary) cov_edge_boundary++;
    if (handshake && !ctrl.discard && ctrl_next.stop) cov_edge_stop++;
    if (s_axis_tvalid && !s_axis_tready && ctrl.accept && !ctrl.boundary && !ctrl.stop &&
        !ctrl.discard && !m_mid && m_open == MaxOpenBatches) begin
      cov_hold16++;
    end

    opens = 1'b0;
    bare_prev = 1'b0;
    took_prev = handshake && !ctrl.discard;
    if (handshake && ctrl.discard) cov_discard_take++;
    if (handshake && !ctrl.discard) begin
      present = 0;
      mixed   = 0;
      for (int unsigned i = 0; i < Lanes; i++) begin
        lane_present[i] = (s_axis_tkeep[i*LaneBytes+:LaneBytes] == '1);
        present += 32'(lane_present[i]);
        mixed += 32'(s_axis_tkeep[i*LaneBytes+:LaneBytes] != '0 && !lane_present[i]);
      end
      m_accepted_prev = present;
      m_errors_prev   = mixed;
      cov_mixed += mixed;
      if (ctrl.boundary) cov_boundary_take++;
      if (ctrl.boundary && s_axis_tlast) cov_boundary_done++;
      if (present != 0 || s_axis_tlast) begin
        opens      = !m_mid;
        beat.valid = lane_present;
        beat.last  = s_axis_tlast;
        beat.tag   = m_tag;
        beat.epoch = epoch;
        for (int unsigned i = 0; i < Lanes; i++) begin
          beat.key[i]     = s_axis_tdata[i*TupleW+:KeyW];
          beat.payload[i] = s_axis_tdata[i*TupleW+KeyW+:PayloadW];
        end
        expected.push_back(beat);
        if (present == 0) cov_bare_close++;
      end else begin
        cov_empty_drop++;
        bare_prev = !m_mid;
      end
    end

    // Batch state
    if (ctrl.stop || ctrl.phase_start) begin
      clear = 1'b1;
      closes.delete();
      epoch++;
    end else begin
      clear = 1'b0;
    end
    if (clear) begin
      m_mid  = 1'b0;
      m_open = 0;
      m_tag  = '0;
    end else begin
      if (batch_closed && m_open != 0) m_open--;
      if (opens) m_open++;
      if (handshake && !ctrl.discard) begin
        if (s_axis_tlast) begin
          m_mid = 1'b0;
          m_tag++;
        end else if (m_accepted_prev != 0) begin
          m_mid = 1'b1;
        end
      end
    end
  endtask

  task automatic check_output();
    exp_beat_t beat;

    if (out_pending) begin
      if (!out_valid) fail("out_valid dropped without a handshake");
      if (out_beat !== out_prev) fail("out_beat changed without a handshake");
    end
    out_pending = out_valid && !out_ready;
    out_prev    = out_beat;
    if (out_valid && !out_ready) cov_back_pressure++;

    if (out_valid && out_ready) begin
      if (expected.size() == 0) fail("output beat with none expected");
      beat = expected.pop_front();
      cov_beats_out++;
      if (out_beat.last !== beat.last || out_beat.tag !== beat.tag) begin
        fail($sformatf(
             "beat last %0b tag %0d, expected last %0b tag %0d",
             out_beat.last,
             out_beat.tag,
             beat.last,
             beat.tag
             ));
      end
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (out_beat.lane[i].valid !== beat.valid[i]) begin
          fail($sformatf(
               "lane %0d valid %0b, expected %0b", i, out_beat.lane[i].valid, beat.valid[i]));
        end
        if (out_beat.lane[i].absent !== 1'b0) fail($sformatf("lane %0d absent set", i));
        if (beat.valid[i]) begin
          if (out_beat.lane[i].key !== beat.key[i] ||
              out_beat.lane[i].payload !== beat.payload[i]) begin
            fail($sformatf(
                 "lane %0d tuple %h/%h, expected %h/%h",
                 i,
                 out_beat.lane[i].key,
                 out_beat.lane[i].payload,
                 beat.key[i],
                 beat.payload[i]
                 ));
          end
          if (out_beat.lane[i].hash !== ref_hash(beat.key[i])) begin
            fail($sformatf(
                 "lane %0d key %h hash %h, expected %h",
                 i,
                 beat.key[i],
                 out_beat.lane[i].hash,
                 ref_hash(
                     beat.key[i]
                 )
                 ));
          end
          for (int unsigned v = 0; v < Vectors; v++) begin
            if (beat.key[i] == VectorKey[v]) begin
              if (out_beat.lane[i].hash !== VectorHash[v]) begin
                fail($sformatf("test vector %h hash %h", VectorKey[v], out_beat.lane[i].hash));
              end
              cov_vectors++;
            end
          end
        end
      end
      if (beat.last && beat.epoch == epoch) begin
        closes.push_back('{due: cycle + close_delay});
      end
    end
  endtask

  // STATE COMPARE AT THE FALLING EDGE
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        if (mid_batch !== m_mid) fail($sformatf("mid_batch %0b, expected %0b", mid_batch, m_mid));
        if (open_batches !== (TagW + 1)'(m_open)) begin
          fail($sformatf("open_batches %0d, expected %0d", open_batches, m_open));
        end
        if (expected.size() != 0 && empty) fail("empty with beats in flight");
      end
    end
  end

  // SEQUENCE HELPERS
  task automatic set_mode(input bit accept, input bit boundary, input bit discard, input bit stop);
    @(negedge clk);
    ctrl_next.accept      = accept;
    ctrl_next.boundary    = boundary;
    ctrl_next.discard     = discard;
    ctrl_next.stop        = stop;
    ctrl_next.phase_start = 1'b0;
  endtask

  task automatic pulse_phase_start();
    @(negedge clk);
    ctrl_next.phase_start = 1'b1;
    @(negedge clk);
    ctrl_next.phase_start = 1'b0;
  endtask

  task automatic wait_drained(input int unsigned limit);
    int unsigned waited = 0;
    while (!(empty && expected.size() == 0)) begin
      @(negedge clk);
      waited++;
      if (waited > limit) fail("ingress did not drain");
    end
  endtask

  task automatic random_knobs();
    int unsigned ready_choice[4] = '{10, 50, 90, 100};
    int unsigned valid_choice[3] = '{30, 80, 100};
    p_ready      = ready_choice[$urandom_range(3)];
    p_valid      = valid_choice[$urandom_range(2)];
    p_last       = $urandom_range(50);
    p_absent     = $urandom_range(30);
    p_mixed      = $urandom_range(15);
    p_directed   = $urandom_range(3) == 0 ? 20 : 0;
    p_no_tuple   = $urandom_range(10);
    close_delay  = $urandom_range(40);
    close_enable = $urandom_range(3) != 0;
  endtask

  task automatic reset_dut(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // EPISODES
  task automatic episode_traffic();
    random_knobs();
    set_mode(1'b1, 1'b0, 1'b0, 1'b0);
    repeat ($urandom_range(100, 400)) @(negedge clk);
  endtask

  task automatic episode_boundary();
    p_valid = 100;
    p_last  = $urandom_range(5, 30);
    set_mode($urandom_range(1) == 1, 1'b1, 1'b0, 1'b0);
    repeat ($urandom_range(50, 200)) @(negedge clk);
    close_enable = 1'b1;
  endtask

  // Boundary entered mid-batch: the batch must finish, then nothing is taken
  task automatic episode_boundary_directed();
    int unsigned waited = 0;
    p_valid      = 100;
    p_ready      = 100;
    p_last       = 0;
    p_no_tuple   = 0;
    close_enable = 1'b1;
    set_mode(1'b1, 1'b0, 1'b0, 1'b0);
    while (!m_mid) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) fail("no batch started before boundary");
    end
    p_last = 20;
    set_mode(1'b0, 1'b1, 1'b0, 1'b0);
    @(negedge clk);
    boundary_offered = 0;
    boundary_taken   = 0;
    waited           = 0;
    while (m_mid) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) fail("boundary batch did not finish");
    end
    // Under the boundary a taken beat holds tready low for one cycle
    if (2 * boundary_taken + 1 < boundary_offered) begin
      fail($sformatf("boundary took %0d of %0d offered beats", boundary_taken, boundary_offered));
    end
    repeat (50) @(negedge clk);
  endtask

  task automatic episode_discard();
    p_valid = $urandom_range(30, 100);
    set_mode(1'b0, 1'b0, 1'b1, 1'b0);
    repeat ($urandom_range(20, 100)) @(negedge clk);
    set_mode(1'b0, 1'b0, 1'b0, 1'b0);
    pulse_phase_start();
  endtask

  task automatic episode_stop();
    // Stop wins over accept
    set_mode($urandom_range(1) == 1, 1'b0, 1'b0, 1'b1);
    spurious_close = 1'b1;
    wait_drained(2000);
    cov_stop_drain++;
    repeat ($urandom_range(1, 10)) @(negedge clk);
    set_mode(1'b0, 1'b0, 1'b1, 1'b0);
    repeat ($urandom_range(5, 40)) @(negedge clk);
    spurious_close = 1'b0;
    set_mode(1'b0, 1'b0, 1'b0, 1'b0);
    repeat (2) @(negedge clk);
    pulse_phase_start();
    set_mode(1'b1, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic episode_idle();
    set_mode(1'b0, 1'b0, 1'b0, 1'b0);
    p_ready      = 100;
    close_enable = 1'b1;
    close_delay  = 2;
    wait_drained(2000);
    repeat ($urandom_range(20, 200)) @(negedge clk);
    if (m_open != 32'(m_mid)) fail($sformatf("%0d batches left open after drain", m_open));
    pulse_phase_start();
  endtask

  task automatic episode_reset();
    random_knobs();
    set_mode(1'b1, 1'b0, 1'b0, 1'b0);
    repeat ($urandom_range(5, 60)) @(negedge clk);
    reset_dut($urandom_range(1, 4));
  endtask

  // Sixteen short batches with no close, then release
  task automatic episode_hold16();
    p_valid      = 100;
    p_ready      = 100;
    p_last       = 50;
    p_absent     = 0;
    p_mixed      = 0;
    close_enable = 1'b0;
    set_mode(1'b1, 1'b0, 1'b0, 1'b0);
    repeat (150) @(negedge clk);
    if (m_open != MaxOpenBatches && !m_mid) begin
      fail($sformatf("only %0d batches open with closes held", m_open));
    end
    close_delay  = 0;
    close_enable = 1'b1;
    repeat (100) @(negedge clk);
  endtask

  // Full rate with an always-ready sink
  task automatic episode_full_rate();
    int unsigned beats = 0;
    int unsigned cycles = 1000;
    p_valid      = 100;
    p_ready      = 100;
    p_last       = 3;
    p_absent     = 0;
    p_mixed      = 0;
    close_delay  = 2;
    close_enable = 1'b1;
    set_mode(1'b1, 1'b0, 1'b0, 1'b0);
    repeat (20) @(negedge clk);
    for (int unsigned i = 0; i < cycles; i++) begin
      @(posedge clk);
      beats += 32'(s_axis_tvalid && s_axis_tready);
    end
    if (beats < cycles - 1)
      fail($sformatf("full rate took %0d beats in %0d cycles", beats, cycles));
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(int'(seed)));
    for (int unsigned v = 0; v < Vectors; v++) begin
      if (ref_hash(VectorKey[v]) != VectorHash[v]) fail("reference hash fails a test vector");
    end

    // A falling edge on rst_n, also from a random two-state start
    rst_n = 1'b1;
    #0;
    rst_n            = 1'b0;
    s_axis_tvalid    = 1'b0;
    s_axis_tdata     = '0;
    s_axis_tkeep     = '0;
    s_axis_tlast     = 1'b0;
    ctrl_next        = '0;
    batch_closed     = 1'b0;
    out_ready        = 1'b1;
    taken            = 1'b0;
    vector_index     = 0;
    epoch            = 0;

    // Source valid during reset and in the first cycles after it
    p_valid          = 100;
    ctrl_next.accept = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    p_directed = 100;
    p_last = 50;
    repeat (20) @(negedge clk);
    p_directed = 0;

    episode_full_rate();
    episode_hold16();
    episode_boundary_directed();
    episode_discard();

    // Full-rate input up to the stop
    p_valid = 100;
    p_ready = 100;
    set_mode(1'b1, 1'b0, 1'b0, 1'b0);
    repeat (20) @(negedge clk);
    episode_stop();
    episode_reset();

    for (int unsigned e = 0; e < Episodes; e++) begin
      case ($urandom_range(
          9
      ))
        0, 1, 2: episode_traffic();
        3: episode_boundary();
        4: episode_discard();
        5: episode_stop();
        6: episode_idle();
        7: episode_reset();
        8: episode_hold16();
        default: episode_full_rate();
      endcase
    end
    episode_idle();

    if (cov_beats_out < 1000) fail($sformatf("only %0d beats out", cov_beats_out));
    if (cov_mixed == 0) fail("no mixed lane seen");
    if (cov_bare_close == 0) fail("no bare close seen");
    if (cov_empty_drop == 0) fail("no empty beat dropped");
    if (cov_hold16 == 0) fail("the 16-batch hold was not reached");
    if (cov_boundary_take == 0 || cov_boundary_done == 0) fail("no boundary batch finished");
    if (cov_discard_take == 0) fail("nothing discarded");
    if (cov_back_pressure == 0) fail("no back pressure");
    if (cov_vectors == 0) fail("no test vector hashed");
    if (cov_edge_boundary == 0) fail("no beat taken in the last cycle before a boundary");
    if (cov_edge_stop == 0) fail("no beat taken in the last cycle before a stop");
    $display("tb_ingress: %0d beats out, %0d mixed lanes, %0d hold cycles, %0d vectors",
             cov_beats_out, cov_mixed, cov_hold16, cov_vectors);
    $display("PASS tb_ingress");
    $finish;
  end

endmodule
