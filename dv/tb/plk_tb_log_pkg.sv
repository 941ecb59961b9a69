// Port logs shared by interfaces and classes

// Queues live here because Verilator cannot reach a queue through a
// virtual interface.
package plk_tb_log_pkg;
  bit [31:0] in_data[$];
  bit [63:0] in_time[$];
  int unsigned in_lost[$];
  int unsigned swap_frames[$];

  // Accepted confirmations in the order plk_ctx took them
  int unsigned conf_channel[$];
  bit [31:0] conf_tsync[$];
  bit [31:0] conf_freq[$];

  bit [63:0] out_data[$];
  bit [7:0] out_keep[$];
  bit out_last[$];
  bit out_cut[$];
endpackage
