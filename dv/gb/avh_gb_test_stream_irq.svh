// Mixed TKEEP lanes among tuples: each is dropped and counted, and the stream bit raises irq when enabled
class avh_gb_test_stream_irq extends avh_gb_test_directed;
  localparam int unsigned Beats = 48;
  localparam int unsigned BatchBeats = 12;

  function new(avh_gb_tb_env env);
    super.new(env, "stream_irq");
  endfunction

  // Neither empty nor full, with the single-bit and one-short patterns often
  function bit [15:0] mixed_keep();
    case ($urandom_range(3, 0))
      0: return 16'd1 << $urandom_range(15, 0);
      1: return ~(16'd1 << $urandom_range(15, 0));
      default: begin
        bit [15:0] keep;
        do keep = 16'($urandom()); while (keep == '0 || keep == '1);
        return keep;
      end
    endcase
  endfunction

  virtual task run();
    avh_gb_tb_job job;
    bit [63:0]    pool[$];
    tb_beat_t     beat;
    int unsigned  mixed;
    int unsigned  waited;
    bit [31:0]    status;
    bit [31:0]    count;

    env.init();
    job = env.new_job(6, 64);
    random_functions(job);
    env.start_job(job);
    env.reg_write(TbRegIntEnable, 32'd1 << GbTbIntStream);
    env.unique_keys(60, pool);

    // BEATS
    // Lane 0 of the first beat is always mixed, the other lanes hold a tuple, nothing or a mixed keep
    mixed = 0;
    for (int n = 0; n < Beats; n++) begin
      beat.data = '0;
      beat.keep = '0;
      beat.tuples = 0;
      beat.batch = -1;
      beat.first = (n % BatchBeats == 0);
      for (int lane = 0; lane < TbLanes; lane++) begin
        bit [63:0] key;
        bit [63:0] value;
        key = pool[$urandom_range(pool.size() - 1, 0)];
        value = any_value();
        beat.data[128*lane+:128] = {value, key};
        if (n == 0 && lane == 0) begin
          beat.keep[16*lane+:16] = mixed_keep();
          mixed++;
          continue;
        end
        case ($urandom_range(5, 0))
          0: ;
          1, 2: begin
            beat.keep[16*lane+:16] = mixed_keep();
            mixed++;
          end
          default: begin
            beat.keep[16*lane+:16] = '1;
            beat.tuples++;
            env.model.apply(key, value);
          end
        endcase
      end
      beat.last = (n % BatchBeats == BatchBeats - 1);
      env.source.push(beat);
      if (beat.last) env.model.batch_closed();
    end
    env.stream_errors_expected = 1;
    env.source.wait_idle();
    tb_info($sformatf("%0d beats, %0d mixed lanes", Beats, mixed));

    // Stream bit alone, read while irq is high
    waited = 0;
    while (env.ctrl.irq !== 1'b1 && waited < 1000) begin
      env.cycles(1);
      waited++;
    end
    if (env.ctrl.irq !== 1'b1) tb_error("irq low with the stream bit enabled after the mixed lanes");
    env.reg_read(TbRegIntStatus, status);
    if (status != (32'd1 << GbTbIntStream)) tb_error($sformatf("INT_STATUS %h, expected the stream bit alone", status));
    env.reg_read(TbRegStreamErrors, count);
    if (count != mixed) tb_error($sformatf("STREAM_ERRORS %0d, expected %0d", count, mixed));

    // W1C drops irq, and STREAM_ERRORS stays
    env.reg_write(TbRegIntStatus, 32'd1 << GbTbIntStream);
    env.cycles(4);
    if (env.ctrl.irq !== 1'b0) tb_error("irq high after the stream bit was cleared");
    env.reg_read(TbRegIntStatus, status);
    if (status != 0) tb_error($sformatf("INT_STATUS %h after W1C", status));
    env.reg_read(TbRegStreamErrors, count);
    if (count != mixed) tb_error($sformatf("STREAM_ERRORS %0d after W1C, expected %0d", count, mixed));

    // Tuples of the kept lanes only
    env.reg_write(TbRegIntEnable, GbTbIntAll);
    env.finish();
    env.wait_scan_done();
    env.check_job("job with mixed lanes");
    env.stream_errors_expected = 0;
  endtask
endclass
