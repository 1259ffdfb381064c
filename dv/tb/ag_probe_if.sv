`timescale 1fs / 1fs

// Live adaptive state inside the device, read by the testbench only.
interface ag_probe_if;
  logic [109:0] coef_live;  // ag_eq, for the word on cond_word_s3
  logic [127:0] levels_live;  // ag_lvl, for the word on eq_word_s4
  logic         apb_req;  // ag_apb_bridge request to the core
  logic         regs_ack;  // core acknowledge of a performed access
  logic         regs_core_ready;
  logic         tr_word;  // ag_tr takes a word with CTRL.ENABLE set
  logic         tr_settle_lock;  // that word closes a settle window and its block sets phase lock
endinterface
