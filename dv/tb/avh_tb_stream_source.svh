// AXI4-Stream tuple source
class avh_tb_stream_source;
  virtual avh_tb_stream_if vif;
  tb_beat_t                queue[$];
  int unsigned             valid_pct = 100;
  bit                      presenting;

  // Phase statistics, restarted by mark_phase()
  longint                  first_accept_cycle;
  longint                  last_accept_cycle;
  longint unsigned         beats_accepted;
  longint unsigned         tuples_accepted;
  longint                  batch_open_cycle[$];  // accept cycle of each batch's first beat

  function new(virtual avh_tb_stream_if vif);
    this.vif = vif;
    mark_phase();
  endfunction

  function void mark_phase();
    first_accept_cycle = -1;
    last_accept_cycle = -1;
    beats_accepted = 0;
    tuples_accepted = 0;
    batch_open_cycle.delete();
  endfunction

  function void push(tb_beat_t beat);
    queue.push_back(beat);
  endfunction

  function bit idle();
    return (queue.size() == 0) && !presenting;
  endfunction

  function void flush();
    queue.delete();
  endfunction

  // Presents the head beat in the current cycle, ahead of the next clock edge
  function void present_now();
    if (presenting || queue.size() == 0) return;
    vif.tdata <= queue[0].data;
    vif.tkeep <= queue[0].keep;
    vif.tlast <= queue[0].last;
    vif.tvalid <= 1'b1;
    presenting = 1;
  endfunction

  task wait_idle();
    while (!idle()) @(posedge vif.clk);
  endtask

  task run();
    tb_beat_t beat;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (vif.tready === 1'b1) tb_error("s_axis_tready high in reset");
        presenting = 0;
        vif.tvalid <= 1'b0;
        continue;
      end
      if (presenting && vif.tready === 1'b1) begin
        beat = queue.pop_front();
        presenting = 0;
        if (first_accept_cycle < 0) first_accept_cycle = longint'(tb_cycle);
        last_accept_cycle = longint'(tb_cycle);
        beats_accepted++;
        tuples_accepted += beat.tuples;
        if (beat.first && beat.batch >= 0) begin
          while (batch_open_cycle.size() <= beat.batch) batch_open_cycle.push_back(-1);
          batch_open_cycle[beat.batch] = longint'(tb_cycle);
        end
      end
      if (!presenting) begin
        if (queue.size() != 0 && tb_chance(valid_pct)) begin
          vif.tdata <= queue[0].data;
          vif.tkeep <= queue[0].keep;
          vif.tlast <= queue[0].last;
          vif.tvalid <= 1'b1;
          presenting = 1;
        end else begin
          vif.tvalid <= 1'b0;
        end
      end
    end
  endtask
endclass
