// Register model

class plk_ch_bank;
  bit [31:0] cfg_word;
  bit [31:0] sync_word;
  int epoch;
endclass

class plk_reg_model;
  plk_tb_cfg cfg;

  // Mirror of the writable state
  bit [31:0] ctrl;
  bit [31:0] irq_enable;
  bit [31:0] ch_enable;
  bit [15:0] thresh[3];
  bit [31:0] shadow_cfg[];
  bit [31:0] shadow_sync[];
  plk_ch_bank current[];
  plk_ch_bank previous[];
  bit held[];
  int unsigned commit_frame[];
  int unsigned commits;
  int unsigned swaps;
  bit swap_requested;
  int unsigned newest;

  function new(plk_tb_cfg cfg);
    this.cfg = cfg;
    shadow_cfg = new[cfg.num_ch];
    shadow_sync = new[cfg.num_ch];
    current = new[cfg.num_ch];
    previous = new[cfg.num_ch];
    held = new[cfg.num_ch];
    commit_frame = new[cfg.num_ch];
    foreach (current[c]) begin
      current[c]  = new();
      previous[c] = new();
    end
    reset();
  endfunction

  // Reset values
  function void reset();
    ctrl = 32'h0000_00A0;
    irq_enable = 0;
    ch_enable = 0;
    thresh[0] = ACQ_PRE_THRESH_RESET;
    thresh[1] = ACQ_DET_THRESH_RESET;
    thresh[2] = ACQ_CONF_THRESH_RESET;
    for (int c = 0; c < cfg.num_ch; c++) begin
      shadow_cfg[c] = 32'h1000_800C;
      shadow_sync[c] = 32'h1ACF_FC1D;
      current[c].cfg_word = 32'h1000_800C;
      current[c].sync_word = 32'h1ACF_FC1D;
      current[c].epoch = 0;
      previous[c].cfg_word = 32'h1000_800C;
      previous[c].sync_word = 32'h1ACF_FC1D;
      previous[c].epoch = 0;
      held[c] = 0;
      commit_frame[c] = 0;
    end
    commits = 0;
    swaps = 0;
    swap_requested = 0;
  endfunction

  function bit [31:0] ch_mask();
    return (cfg.num_ch >= 32) ? 32'hFFFF_FFFF : (32'd1 << cfg.num_ch) - 1;
  endfunction

  function bit [15:0] ch_addr(int channel, bit [15:0] offset);
    return REG_CH_BASE + 16'(channel) * REG_CH_STRIDE + offset;
  endfunction

  function bit [15:0] coef_addr(int index);
    return REG_COEF_BASE + 16'(4 * index);
  endfunction

  function bit [31:0] build_value();
    return {
      4'd0,
      4'($clog2(cfg.max_payload)),
      4'($clog2(cfg.max_pilot_spacing)),
      4'($clog2(cfg.acq_n)),
      8'(cfg.num_ctx),
      8'(cfg.num_ch)
    };
  endfunction

  function bit [31:0] ctrl_value(bit enable, bit bypass, bit [3:0] shift);
    return {24'd0, shift, 2'b00, bypass, enable};
  endfunction

  // Channel settings word
  function bit [31:0] cfg_value(int rate_code, int rolloff, int pilot_len, int interp, int spacing,
                                int payload);
    bit [31:0] value = 0;
    value[1:0] = 2'(rate_code);
    value[2] = 1'(rolloff);
    value[3] = (pilot_len == 16);
    value[4] = 1'(interp);
    value[17:8] = 10'(spacing);
    value[31:20] = 12'(payload);
    return value;
  endfunction

  function int spacing_of(int channel);
    return int'(current[channel].cfg_word[17:8]);
  endfunction

  function bit [31:0] default_pre_thresh();
    return 32'(ACQ_PRE_THRESH_RESET);
  endfunction

  function bit [31:0] default_det_thresh();
    return 32'(ACQ_DET_THRESH_RESET);
  endfunction

  function bit [31:0] default_conf_thresh();
    return 32'(ACQ_CONF_THRESH_RESET);
  endfunction

  function bit swap_pending(bit [31:0] status_value);
    return status_value[1];
  endfunction

  // Decode an address into a channel block offset, or -1
  function int channel_of(bit [15:0] addr);
    if (addr >= REG_CH_BASE && addr < REG_CH_BASE + 16'(cfg.num_ch) * REG_CH_STRIDE)
      return int'((addr - REG_CH_BASE) / REG_CH_STRIDE);
    return -1;
  endfunction

  function bit is_coef(bit [15:0] addr);
    return addr >= REG_COEF_BASE && addr < REG_COEF_BASE + 16'(4 * 12 * cfg.num_ch);
  endfunction

  function bit is_mapped(bit [15:0] addr);
    if (addr[1:0] != 0) return 0;
    if (addr <= REG_ACQ_CONF_THRESH) return 1;
    if (addr >= REG_CNT_CONFIRM && addr <= REG_CNT_ABORT) return 1;
    if (channel_of(addr) >= 0) return 1;
    return is_coef(addr);
  endfunction

  function bit is_read_only(bit [15:0] addr);
    int c = channel_of(addr);
    if (c >= 0) return (addr - ch_addr(c, 0)) >= REG_CH_CUR_CFG;
    case (addr)
      REG_ID, REG_BUILD, REG_STATUS, REG_FRAME, REG_COMMIT_READY, REG_ACTIVE: return 1;
      default: return addr >= REG_CNT_CONFIRM && addr <= REG_CNT_ABORT;
    endcase
  endfunction

  function string name_of(bit [15:0] addr);
    int c = channel_of(addr);
    string names[8] = '{
        "SHADOW_CFG",
        "SHADOW_SYNC",
        "CUR_CFG",
        "CUR_SYNC",
        "CUR_STATE",
        "CUR_FRAME",
        "PREV_CFG",
        "PREV_SYNC"
    };
    if (!is_mapped(addr)) return "unmapped";
    if (c >= 0) return $sformatf("CH%0d.%s", c, names[(addr-ch_addr(c, 0))/4]);
    if (is_coef(addr)) return $sformatf("COEF[%0d]", (addr - REG_COEF_BASE) / 4);
    case (addr)
      REG_ID: return "ID";
      REG_BUILD: return "BUILD";
      REG_CTRL: return "CTRL";
      REG_STATUS: return "STATUS";
      REG_IRQ_STATUS: return "IRQ_STATUS";
      REG_IRQ_ENABLE: return "IRQ_ENABLE";
      REG_FRAME: return "FRAME";
      REG_SWAP: return "SWAP";
      REG_CH_ENABLE: return "CH_ENABLE";
      REG_COMMIT: return "COMMIT";
      REG_COMMIT_READY: return "COMMIT_READY";
      REG_ACTIVE: return "ACTIVE";
      REG_ACQ_PRE_THRESH: return "ACQ_PRE_THRESH";
      REG_ACQ_DET_THRESH: return "ACQ_DET_THRESH";
      REG_ACQ_CONF_THRESH: return "ACQ_CONF_THRESH";
      REG_CNT_CONFIRM: return "CNT_CONFIRM";
      REG_CNT_DROP: return "CNT_DROP";
      REG_CNT_DUPLICATE: return "CNT_DUPLICATE";
      REG_CNT_RING_TRUNC: return "CNT_RING_TRUNC";
      REG_CNT_RECORD: return "CNT_RECORD";
      REG_CNT_OVERRUN: return "CNT_OVERRUN";
      REG_CNT_COMMIT: return "CNT_COMMIT";
      REG_CNT_ABORT: return "CNT_ABORT";
      default: return "reserved";
    endcase
  endfunction

  function bit cfg_legal(bit [31:0] value);
    int spacing = int'(value[17:8]);
    int payload = int'(value[31:20]);
    if (value[7:5] != 0 || value[19:18] != 0) return 0;
    if (spacing < 32 || spacing > cfg.max_pilot_spacing) return 0;
    return payload >= 1 && payload <= cfg.max_payload;
  endfunction

  function bit read_refused(bit [15:0] addr);
    return !is_mapped(addr);
  endfunction

  // Expected PSLVERR of a full-strobe write
  function bit write_refused(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    int c = channel_of(addr);
    if (!is_mapped(addr) || strb != 4'hF || is_read_only(addr)) return 1;
    if (is_coef(addr)) return swap_requested;
    if (c >= 0) return (addr == ch_addr(c, REG_CH_SHADOW_CFG)) && !cfg_legal(data);
    case (addr)
      REG_CTRL: return data[7:4] < 4;
      REG_SWAP: return data[0] && swap_requested;
      REG_COMMIT: return (data & ch_mask() & held_mask()) != 0;
      default: return 0;
    endcase
  endfunction

  function bit [31:0] held_mask();
    bit [31:0] mask = 0;
    foreach (held[c]) mask[c] = held[c];
    return mask;
  endfunction

  // Age commit holds with the newest frame
  function void age(int unsigned newest);
    this.newest = newest;
    foreach (held[c])
    if (held[c] && $signed(newest - commit_frame[c]) >= cfg.hold_frames()) held[c] = 0;
  endfunction

  // Apply an accepted write and log it for the model
  function void written(bit [15:0] addr, bit [31:0] data, int unsigned frame, plk_scoreboard sb);
    int c = channel_of(addr);
    if (c >= 0) begin
      if (addr == ch_addr(c, REG_CH_SHADOW_CFG)) shadow_cfg[c] = data;
      else shadow_sync[c] = data;
      sb.add_event(frame, PLK_EV_SHADOW, c, shadow_cfg[c], shadow_sync[c]);
      return;
    end
    if (is_coef(addr)) begin
      sb.add_event(frame, PLK_EV_COEF, (addr - REG_COEF_BASE) / 4, 32'($signed(data[15:0])));
      return;
    end
    case (addr)
      REG_CTRL: begin
        ctrl = data & 32'h0000_00F3;
        sb.add_event(frame, PLK_EV_CTRL, ctrl);
      end
      REG_IRQ_ENABLE: irq_enable = data & 32'hFF;
      REG_SWAP:
      if (data[0]) begin
        swap_requested = 1;
        swaps++;
        sb.add_event(frame, PLK_EV_SWAP);
      end
      REG_CH_ENABLE: begin
        ch_enable = data & ch_mask();
        sb.add_event(frame, PLK_EV_CH_ENABLE, ch_enable);
      end
      REG_COMMIT: begin
        bit [31:0] mask = data & ch_mask();
        for (int k = 0; k < cfg.num_ch; k++)
        if (mask[k]) begin
          previous[k].cfg_word = current[k].cfg_word;
          previous[k].sync_word = current[k].sync_word;
          previous[k].epoch = current[k].epoch;
          current[k].cfg_word = shadow_cfg[k];
          current[k].sync_word = shadow_sync[k];
          current[k].epoch = (current[k].epoch + 1) % 256;
          commit_frame[k] = frame;
          held[k] = 1;
        end
        if (mask != 0) begin
          commits++;
          sb.add_event(frame, PLK_EV_COMMIT, mask);
        end
      end
      REG_ACQ_PRE_THRESH, REG_ACQ_DET_THRESH, REG_ACQ_CONF_THRESH: begin
        thresh[(addr-REG_ACQ_PRE_THRESH)/4] = data[15:0];
        sb.add_event(frame, PLK_EV_THRESH, thresh[0], thresh[1], thresh[2]);
      end
      default: ;
    endcase
  endfunction

  // Predict a read; mask gives the bits the mirror knows exactly
  function void predict(bit [15:0] addr, output bit [31:0] value, output bit [31:0] mask);
    int c = channel_of(addr);
    value = 0;
    mask  = 32'hFFFF_FFFF;
    if (!is_mapped(addr) || is_coef(addr) || addr == REG_COMMIT) return;
    if (c >= 0) begin
      case (addr - ch_addr(
          c, 0
      ))
        REG_CH_SHADOW_CFG: value = shadow_cfg[c];
        REG_CH_SHADOW_SYNC: value = shadow_sync[c];
        REG_CH_CUR_CFG: value = current[c].cfg_word;
        REG_CH_CUR_SYNC: value = current[c].sync_word;
        REG_CH_CUR_STATE: begin
          value = {
            8'd0,
            8'(previous[c].epoch),
            6'd0,
            ch_enable[c] && ctrl[0],
            held[c],
            8'(current[c].epoch)
          };
          mask[8] = 0;
        end
        REG_CH_CUR_FRAME: value = commit_frame[c];
        REG_CH_PREV_CFG: value = previous[c].cfg_word;
        default: value = previous[c].sync_word;
      endcase
      return;
    end
    case (addr)
      REG_ID: value = ID_VALUE;
      REG_BUILD: value = build_value();
      REG_CTRL: value = ctrl;
      REG_IRQ_ENABLE: value = irq_enable;
      REG_CH_ENABLE: value = ch_enable;
      REG_COMMIT_READY: begin
        value = ch_mask() & ~held_mask();

        // Leave out channels whose hold ends within two frames of now
        for (int k = 0; k < cfg.num_ch; k++) begin
          int age_frames = $signed(newest - commit_frame[k]) - cfg.hold_frames();
          if (commits > 0 && age_frames >= -2 && age_frames <= 2) mask[k] = 0;
        end
      end
      REG_ACQ_PRE_THRESH, REG_ACQ_DET_THRESH, REG_ACQ_CONF_THRESH:
      value = {16'd0, thresh[(addr-REG_ACQ_PRE_THRESH)/4]};
      REG_CNT_COMMIT: value = commits;
      REG_SWAP: begin
        value = 0;
        mask  = 32'hFFFF_00FE;
      end
      default: mask = 0;
    endcase
  endfunction
endclass
