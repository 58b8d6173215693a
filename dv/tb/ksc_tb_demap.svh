// ----------------------------------------------------------------------------
// ksc_tb_demap.svh : demapper model driving the soft-bit stream
// ----------------------------------------------------------------------------

class ksc_tb_packet;
  int              carrier;
  int              slot;
  bit [127:0]      beats[];
  int              send_beats;
  bit              no_last;
  bit              first_flag = 1;
  longint unsigned start_cycle;
  int              gap_pct = 10;
  int              region_key = -1;
  longint unsigned accept_cycle[];
  bit              done;
  bit              killed;

  function new(int carrier, int slot, int count);
    this.carrier = carrier;
    this.slot    = slot;
    beats        = new[count];
    accept_cycle = new[count];
    send_beats   = count;
  endfunction
endclass

virtual class ksc_tb_beat_listener;
  pure virtual function void on_beat(ksc_tb_packet packet, int beat, longint unsigned cycle);
endclass

class ksc_tb_demap;
  virtual ksc_tb_axis_if vif;
  virtual ksc_tb_sys_if  sys;
  ksc_tb_beat_listener   listener;
  ksc_tb_packet          queue[$];
  ksc_tb_packet          current;
  bit                    stop_now;
  int                    beats_sent;
  int                    stalls;

  // A gapless demapper never drops TVALID on its own, within or between packets
  bit                    gapless;

  function new(virtual ksc_tb_axis_if vif, virtual ksc_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function void send(ksc_tb_packet packet);
    queue.push_back(packet);
  endfunction

  function bit idle();
    return queue.size() == 0 && current == null;
  endfunction

  // Stops the stream at the next beat boundary and drops queued packets, as a
  // demapper reset together with the block would
  function void stop();
    stop_now = 1;
  endfunction

  task run();
    vif.tvalid = 0;
    vif.tdata  = 0;
    vif.tkeep  = 0;
    vif.tlast  = 0;
    vif.tuser  = 0;
    fork
      drive();
    join_none
  endtask

  // The next packet of a gapless stream is driven in the cycle of the last handshake, so that
  // TVALID stays high and the last beat is not presented twice
  task drive();
    bit chained = 0;
    forever begin
      if (!chained) @(posedge vif.clk);
      chained = 0;
      if (stop_now) begin
        if (current != null) current.killed = 1;
        foreach (queue[i]) queue[i].killed = 1;
        queue.delete();
        current  = null;
        stop_now = 0;
        vif.tvalid <= 0;
        continue;
      end
      if (queue.size() == 0 || queue[0].start_cycle > sys.cycle || !sys.rst_n) continue;
      current = queue.pop_front();
      send_packet(current);
      if (stop_now) current.killed = 1;
      else current.done = 1;
      current = null;
      if (gapless && !stop_now && queue.size() != 0 && queue[0].start_cycle <= sys.cycle) chained = 1;
      else vif.tvalid <= 0;
    end
  endtask

  task send_packet(ksc_tb_packet packet);
    for (int b = 0; b < packet.send_beats; b++) begin
      while (!gapless && chance(packet.gap_pct)) begin
        vif.tvalid <= 0;
        @(posedge vif.clk);
        if (stop_now) return;
      end
      vif.tvalid <= 1;
      vif.tdata  <= packet.beats[b];
      vif.tkeep  <= 16'($urandom);
      vif.tlast  <= (b == packet.send_beats - 1) && !packet.no_last;
      vif.tuser  <= {packet.first_flag && (b == 0), 8'(packet.slot), 3'(packet.carrier)};
      do begin
        @(posedge vif.clk);
        if (stop_now) return;
        if (!vif.tready) stalls++;
      end while (!(vif.tvalid && vif.tready));
      packet.accept_cycle[b] = sys.cycle;
      beats_sent++;
      if (listener != null) listener.on_beat(packet, b, sys.cycle);
    end
  endtask
endclass
