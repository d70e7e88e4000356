// AXI4-Stream result sink
class avh_tb_stream_sink;
  virtual avh_tb_stream_if vif;
  int unsigned             ready_pct = 100;
  bit                      hold;          // TREADY forced low
  avh_tb_scoreboard        scoreboard;
  bit                      waiting;
  bit [511:0]              prev_data;
  bit [63:0]               prev_keep;
  bit                      prev_last;
  longint unsigned         beats_taken;

  function new(virtual avh_tb_stream_if vif, avh_tb_scoreboard scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  // Subclasses send the beats to a checker of their own
  virtual function void take(bit [511:0] data, bit [63:0] keep, bit last);
    scoreboard.take(data, keep, last);
  endfunction

  task run();
    bit ready;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (vif.tvalid === 1'b1) tb_error("m_axis_tvalid high in reset");
        waiting = 0;
        vif.tready <= 1'b0;
        continue;
      end
      if ($isunknown(vif.tvalid)) tb_error("m_axis_tvalid unknown");
      if (waiting && (vif.tvalid !== 1'b1 || vif.tdata !== prev_data || vif.tkeep !== prev_keep ||
                      vif.tlast !== prev_last))
        tb_error("m_axis beat dropped or changed before TREADY");
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        beats_taken++;
        take(vif.tdata, vif.tkeep, vif.tlast);
      end
      waiting = (vif.tvalid === 1'b1) && (vif.tready !== 1'b1);
      prev_data = vif.tdata;
      prev_keep = vif.tkeep;
      prev_last = vif.tlast;
      ready = !hold && tb_chance(ready_pct);
      vif.tready <= ready;
    end
  endtask
endclass
