// Record scoreboard against the reference model

class plk_model_event;
  int unsigned frame;
  int kind;
  int unsigned arg0;
  int unsigned arg1;
  int unsigned arg2;
  int order;
endclass

class plk_scoreboard;
  plk_tb_cfg cfg;
  plk_model_event events[$];
  plk_record expected[$];
  int matched;
  int mismatched;
  int aborted_prefix;
  string faults[$];

  // The model cannot see input samples that the block lost, so a record
  // whose overrun flag is set is compared on its framing fields only.
  bit overrun_blind;

  // Replay the samples that the block replaced by zeros (plk_tb_log_pkg::in_lost)
  bit replay_lost;

  function new(plk_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void clear();
    events.delete();
    expected.delete();
    faults.delete();
    matched = 0;
    mismatched = 0;
    aborted_prefix = 0;
  endfunction

  // Log a register side effect for the model
  function void add_event(int unsigned frame, int kind, int unsigned arg0 = 0,
                          int unsigned arg1 = 0, int unsigned arg2 = 0);
    plk_model_event item = new();
    item.frame = frame;
    item.kind  = kind;
    item.arg0  = arg0;
    item.arg1  = arg1;
    item.arg2  = arg2;
    item.order = events.size();
    events.push_back(item);
    if (cfg.verbose > 1)
      $display("[sb] event kind %0d at frame %0d: %08h %08h %08h", kind, frame, arg0, arg1, arg2);
  endfunction

  // Run the model over the logged input and collect its records
  function bit run_model(ref bit [31:0] data[$], ref bit [63:0] times[$]);
    int status;
    int lost = 0;
    if (plk_model_config(
            cfg.num_ch, cfg.num_ctx, cfg.acq_n, cfg.max_pilot_spacing, cfg.max_payload
        ) < 0) begin
      faults.push_back($sformatf("model config: %s", plk_model_error()));
      return 0;
    end
    plk_block_reset();

    // Events carry their own frame, so they go in first
    foreach (events[i]) begin
      status = plk_block_event(events[i].frame, events[i].kind, events[i].arg0, events[i].arg1,
                               events[i].arg2);
      if (status < 0) begin
        faults.push_back($sformatf("model event: %s", plk_model_error()));
        return 0;
      end
    end

    // Push every accepted sample
    $display("[sb] running the model over %0d input samples and %0d events", data.size(),
             events.size());
    foreach (data[i]) begin
      if (replay_lost && lost < plk_tb_log_pkg::in_lost.size() && plk_tb_log_pkg::in_lost[lost] == i)
      begin
        status = plk_block_overrun(times[i]);
        lost++;
      end else begin
        status = plk_block_push(data[i], times[i]);
      end
      if (status < 0) begin
        faults.push_back($sformatf("model push: %s", plk_model_error()));
        return 0;
      end
    end
    if (plk_block_finish() < 0) begin
      faults.push_back($sformatf("model finish: %s", plk_model_error()));
      return 0;
    end

    // Rebuild the model records as if seen on m_axis
    expected.delete();
    for (int r = 0; r < plk_rec_count(); r++) begin
      plk_record item = new();
      string fault;
      int words = plk_rec_words(r);
      for (int w = 0; w < words; w++) item.words.push_back(plk_rec_word(r, w));
      item.last_keep = 8'hFF;
      if (words > 4) begin
        int count = int'(item.words[0][47:32]);
        int used = count - 8 * (words - 5);
        item.last_keep = 8'((1 << used) - 1);
      end
      fault = item.decode();
      if (fault != "") faults.push_back($sformatf("model record %0d: %s", r, fault));
      expected.push_back(item);
    end
    $display("[sb] model gives %0d records", expected.size());
    return 1;
  endfunction

  // Compare every header field but the context id, and list each difference
  function string header_diff(plk_record seen, plk_record want);
    string text = "";
    if (seen.status != want.status)
      text = {text, $sformatf(" status %02h, expected %02h;", seen.status, want.status)};
    if (seen.epoch != want.epoch)
      text = {text, $sformatf(" epoch %0d, expected %0d;", seen.epoch, want.epoch)};
    if (seen.count != want.count)
      text = {text, $sformatf(" count %0d, expected %0d;", seen.count, want.count)};
    if (seen.snr != want.snr)
      text = {text, $sformatf(" snr %04h, expected %04h;", seen.snr, want.snr)};
    if (seen.timestamp != want.timestamp)
      text = {text, $sformatf(" timestamp %016h, expected %016h;", seen.timestamp, want.timestamp)};
    if (seen.frequency != want.frequency)
      text = {text, $sformatf(" frequency %08h, expected %08h;", seen.frequency, want.frequency)};
    if (seen.rate != want.rate)
      text = {text, $sformatf(" rate %08h, expected %08h;", seen.rate, want.rate)};
    if (seen.tsync_frac != want.tsync_frac)
      text = {
        text, $sformatf(" t_sync fraction %0d, expected %0d;", seen.tsync_frac, want.tsync_frac)
      };
    if (seen.metric != want.metric)
      text = {text, $sformatf(" metric %04h, expected %04h;", seen.metric, want.metric)};
    return text;
  endfunction

  function string llr_diff(plk_record seen, plk_record want, int count);
    int wrong = 0;
    int first = -1;
    for (int i = 0; i < count && i < want.llr.size(); i++)
    if (seen.llr[i] != want.llr[i]) begin
      if (first < 0) first = i;
      wrong++;
    end
    if (wrong == 0) return "";
    return $sformatf(
        " %0d of %0d LLRs differ, first LLR %0d is %0d, expected %0d;",
        wrong,
        count,
        first,
        seen.llr[first],
        want.llr[first]
    );
  endfunction

  // The model has no token schedule, so it cannot tell when a context loses
  // its next frame from the sample ring
  function bit ring_cut(plk_record item);
    return item.reason() == 1 && item.cause() == 2;
  endfunction

  // An aborted or ring-truncated record may stop at any segment boundary of the model record
  function string aborted_diff(plk_record seen, plk_record want, int spacing);
    if (seen.reason() != 2 && !ring_cut(seen)) return "neither aborted nor ring-truncated";
    if (seen.epoch != want.epoch)
      return $sformatf("epoch %0d, expected %0d", seen.epoch, want.epoch);
    if (seen.timestamp != want.timestamp) return "timestamp differs";
    if (seen.tsync_frac != want.tsync_frac || seen.metric != want.metric)
      return "acquisition fields differ";
    if (seen.count > want.count)
      return $sformatf("count %0d beyond the model's %0d", seen.count, want.count);
    if (spacing > 0 && seen.count != want.count && seen.count % spacing != 0)
      return $sformatf(
          "count %0d is not a whole number of %0d-symbol segments", seen.count, spacing
      );
    return llr_diff(seen, want, seen.count);
  endfunction

  // Match records by channel and t_sync frame
  function int find(plk_record list[$], int channel, bit [31:0] tsync_frame, ref bit used[]);
    foreach (list[i])
    if (!used[i] && list[i].channel == channel && list[i].tsync_frame == tsync_frame) return i;
    return -1;
  endfunction

  // Check observed records and report what is left over
  function int compare(plk_record seen[$], int unsigned dut_drops, int spacing[]);
    bit used[];
    int unmatched = 0;
    used = new[expected.size()];
    foreach (seen[i]) begin
      int k = find(expected, seen[i].channel, seen[i].tsync_frame, used);
      string diff;
      if (seen[i].context_id >= cfg.num_ctx)
        faults.push_back($sformatf(
                         "record %s names context %0d", seen[i].describe(), seen[i].context_id));
      if (k < 0) begin
        faults.push_back($sformatf("record %s has no model record", seen[i].describe()));
        mismatched++;
        continue;
      end
      used[k] = 1;
      if (overrun_blind && seen[i].overrun()) begin
        diff = "";
        if ((seen[i].status & 8'hDF) != expected[k].status)
          diff = "status differs beyond the overrun flag";
        else if (seen[i].count != expected[k].count) diff = "count differs";
        else if (seen[i].epoch != expected[k].epoch || seen[i].timestamp != expected[k].timestamp)
          diff = "header differs";
        $display("[sb] record %s compared without the lost samples: %s", seen[i].describe(),
                 diff == "" ? "framing fields agree" : diff);
        if (diff != "") begin
          faults.push_back($sformatf("record %s: %s", seen[i].describe(), diff));
          mismatched++;
        end else begin
          matched++;
        end
        continue;
      end
      diff = header_diff(seen[i], expected[k]);
      if (seen[i].count == expected[k].count)
        diff = {diff, llr_diff(seen[i], expected[k], seen[i].count)};
      if (diff != "" && (seen[i].reason() == 2 && expected[k].reason() != 2 || ring_cut(seen[i])))
      begin
        diff = aborted_diff(seen[i], expected[k], spacing[seen[i].channel]);
        if (diff == "") aborted_prefix++;
      end
      if (diff != "") begin
        faults.push_back($sformatf("record %s: %s", seen[i].describe(), diff));
        mismatched++;
      end else begin
        matched++;
      end
    end

    // Model records not seen must be covered by the drop counter
    foreach (used[k]) if (!used[k]) unmatched++;
    if (unmatched > int'(dut_drops))
      faults.push_back($sformatf(
                       "%0d model records missing, only %0d drops counted", unmatched, dut_drops));
    $display(
        "[sb] %0d records matched, %0d mismatched, %0d model records unmatched, %0d drops counted",
        matched, mismatched, unmatched, dut_drops);
    return faults.size();
  endfunction
endclass
