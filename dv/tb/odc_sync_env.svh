// Otley-DC SYNC pin models

// One change of a SYNC output as seen at the port
typedef struct {
  int unsigned     index;
  bit              level;
  longint unsigned edge_num;
  logic [3:0]      fine;
} odc_sync_edge_t;

// Delay cell behind a SYNC output: the pin moves fine steps after the clock edge
class odc_delay_cell;
  bit fine_en;

  function new(bit fine_en);
    this.fine_en = fine_en;
  endfunction

  // Return the pin time of an output change at a clock edge of time t
  function logic [95:0] pin_time(logic [95:0] t, logic [3:0] fine);
    logic [95:0] delay;
    delay = (96'(fine_en ? fine : 4'd0) * 96'(FINE_STEP_TS)) << 24;
    return t + delay;
  endfunction

  // Same as a timestamp with the 8-bit fraction
  function ts_t pin_ts(logic [95:0] t, logic [3:0] fine);
    logic [95:0] pin;
    pin = pin_time(t, fine);
    return {pin[95:32], pin[31:24]};
  endfunction
endclass

// Recorder of both SYNC outputs, sampled in the low phase after each change
class odc_sync_recorder;
  virtual odc_tb_if vif;
  odc_sync_edge_t   edges[2][$];
  logic             last_level[2];
  int unsigned      unknown_count;

  function new(virtual odc_tb_if vif);
    this.vif = vif;
    edges[0].delete();
    edges[1].delete();
    unknown_count = 0;
  endfunction

  // Watch the outputs for the rest of the run
  task automatic run();
    logic       level[2];
    logic [3:0] fine[2];
    if (vif.clk !== 1'b0) @(negedge vif.clk);
    last_level[0] = vif.sync0;
    last_level[1] = vif.sync1;
    forever begin
      @(vif.sync0 or vif.sync1);
      @(negedge vif.clk);
      level[0] = vif.sync0;
      level[1] = vif.sync1;
      fine[0] = vif.sync0_fine;
      fine[1] = vif.sync1_fine;
      for (int n = 0; n < 2; n++) begin
        if ($isunknown(level[n]) || $isunknown(fine[n])) begin
          if (vif.rst_n === 1'b1) unknown_count++;
          last_level[n] = level[n];
          continue;
        end
        if (level[n] !== last_level[n] && !(last_level[n] === 1'bx && level[n] === 1'b0)) begin
          odc_sync_edge_t ev;
          ev.index = n;
          ev.level = level[n];
          ev.edge_num = vif.cycle;
          ev.fine = fine[n];
          edges[n].push_back(ev);
        end
        last_level[n] = level[n];
      end
    end
  endtask
endclass
