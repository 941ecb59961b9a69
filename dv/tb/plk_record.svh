// Output record

class plk_record;
  bit [63:0] words[$];
  bit [7:0] last_keep;
  longint unsigned end_cycle;

  // Header fields
  int channel;
  int context_id;
  bit [7:0] status;
  int epoch;
  int count;
  bit [15:0] snr;
  bit [63:0] timestamp;
  bit [31:0] frequency;
  bit [31:0] rate;
  bit [31:0] tsync_frame;
  bit [7:0] tsync_frac;
  bit [7:0] reserved3;
  bit [15:0] metric;
  byte llr[$];

  function int reason();
    return int'(status[1:0]);
  endfunction

  function int cause();
    return int'(status[3:2]);
  endfunction

  function bit crossed();
    return status[4];
  endfunction

  function bit overrun();
    return status[5];
  endfunction

  // Split the words into fields and report framing faults
  function string decode();
    string fault = "";
    int llr_words;
    if (words.size() < 4)
      return $sformatf("record of %0d words is shorter than its header", words.size());
    channel = int'(words[0][7:0]);
    context_id = int'(words[0][15:8]);
    status = words[0][23:16];
    epoch = int'(words[0][31:24]);
    count = int'(words[0][47:32]);
    snr = words[0][63:48];
    timestamp = words[1];
    frequency = words[2][31:0];
    rate = words[2][63:32];
    tsync_frame = words[3][31:0];
    tsync_frac = words[3][39:32];
    reserved3 = words[3][47:40];
    metric = words[3][63:48];

    // Check the word count against the LLR count
    llr_words = (count + 7) / 8;
    if (words.size() != 4 + llr_words)
      return $sformatf("record has %0d words for %0d LLRs", words.size(), count);

    // Unpack LLRs, first in the lowest byte
    llr.delete();
    for (int i = 0; i < count; i++) llr.push_back(byte'(words[4+i/8][8*(i%8)+:8]));

    // Check padding bytes and their keep bits
    if (llr_words > 0) begin
      int used = count - 8 * (llr_words - 1);
      for (int b = used; b < 8; b++)
      if (words[4+llr_words-1][8*b+:8] != 8'd0)
        fault = $sformatf("padding byte %0d is not zero", b);
      if (last_keep != 8'((1 << used) - 1))
        fault = $sformatf("last tkeep %02h for %0d LLRs", last_keep, used);
    end else if (last_keep != 8'hFF) begin
      fault = $sformatf("last tkeep %02h on a header-only record", last_keep);
    end

    // Check reserved fields
    if (status[7]) fault = "status bit 7 set";
    if (reserved3 != 0) fault = "word 3 bits 47:40 not zero";
    if (status[1:0] == 2'd3) fault = "end reason 3";
    if (status[1:0] != 2'd1 && status[3:2] != 0) fault = "cause set without truncation";
    if (!status[6] && timestamp != 0) fault = "timestamp set while ts_valid is clear";
    return fault;
  endfunction

  function string describe();
    return $sformatf(
        "ch %0d ctx %0d tsync %0d.%0d status %02h epoch %0d count %0d",
        channel,
        context_id,
        tsync_frame,
        tsync_frac,
        status,
        epoch,
        count
    );
  endfunction
endclass
