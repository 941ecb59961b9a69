// Output stream monitor

class plk_out_monitor;
  virtual plk_out_if vif;
  plk_tb_cfg cfg;

  plk_record records[$];
  plk_record partial;
  int framing_faults;
  int cut_records;

  function new(virtual plk_out_if vif, plk_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    framing_faults = 0;
    cut_records = 0;
  endfunction

  task init();
    vif.ready_permille = cfg.ready_permille;
  endtask

  function void set_load(int ready_permille, int stall_permille = 0, int stall_max = 0);
    vif.ready_permille = ready_permille;
    vif.stall_permille = stall_permille;
    vif.stall_max = stall_max;
  endfunction

  function longint unsigned cycle();
    return vif.cycle;
  endfunction

  // Assemble logged beats into records
  function void collect();
    while (plk_tb_log_pkg::out_data.size() > 0) begin
      bit [63:0] data = plk_tb_log_pkg::out_data.pop_front();
      bit [7:0] keep = plk_tb_log_pkg::out_keep.pop_front();
      bit last = plk_tb_log_pkg::out_last.pop_front();
      bit cut = plk_tb_log_pkg::out_cut.pop_front();
      if (cut) begin
        cut_records++;
        partial = null;
        continue;
      end
      if (partial == null) partial = new();
      partial.words.push_back(data);
      if (last) begin
        string fault;
        partial.last_keep = keep;
        partial.end_cycle = vif.cycle;
        fault = partial.decode();
        if (fault != "") begin
          framing_faults++;
          $display("[out] framing fault: %s (%s)", fault, partial.describe());
        end
        $display("[out] record %s", partial.describe());
        records.push_back(partial);
        partial = null;
      end else if (keep != 8'hFF) begin
        framing_faults++;
        $display("[out] framing fault: tkeep %02h before the last word", keep);
      end
    end
  endfunction

  task run();
    fork
      forever begin
        #(3.0 * 256);
        collect();
      end
    join_none
  endtask
endclass
