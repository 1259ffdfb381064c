// REGISTER MIRROR
// Holds what the registers must read after every access that completed
// without an error, with the shadow bank and its committed copy.
class ag_regs_mirror;
  // The register header leaves these two at zero and points to the timing
  // notes, whose field tables give the values below.
  localparam logic [31:0] LockCfgReset = {4'd6, 4'd4, 4'd8, 4'd7, 8'd84, 8'd64};
  localparam logic [31:0] LockTimeReset = {4'd8, 4'd2, 8'd32, 4'd7, 4'd3, 4'd3, 4'd2};

  logic [31:0] shadow[int];  // shadow bank by address
  logic [31:0] committed[int];
  logic [31:0] static_value[int];
  bit          enabled;
  bit          pending;  // commit written while enabled, not yet seen done

  function new();
    reset();
  endfunction

  function void reset();
    static_value.delete();
    static_value[AG_REG_TARGET] = 32'(AG_TARGET_RESET);
    static_value[AG_REG_DCO_INIT] = 32'(AG_DCO_INIT_RESET);
    static_value[AG_REG_DCO_MIN] = 32'(AG_DCO_MIN_RESET);
    static_value[AG_REG_DCO_MAX] = 32'(AG_DCO_MAX_RESET);
    static_value[AG_REG_DEFECT_LEVEL] = 32'(AG_DEFECT_LEVEL_RESET);
    static_value[AG_REG_DEFECT_TIME] = 32'(AG_DEFECT_TIME_RESET);
    static_value[AG_REG_LOCK_CFG] = LockCfgReset;
    static_value[AG_REG_LOCK_TIME] = LockTimeReset;
    static_value[AG_REG_NCO_INIT] = 32'(AG_NCO_INIT_RESET);
    static_value[AG_REG_NCO_MAX] = 32'(AG_NCO_MAX_RESET);
    static_value[AG_REG_PREFILTER] = 32'(AG_PREFILTER_RESET);
    static_value[AG_REG_QUAL_WINDOW] = 32'(AG_QUAL_WINDOW_RESET);
    shadow.delete();
    for (int i = 0; i < AG_NTAP; i++)
    shadow[AG_REG_COEF0+4*i] = (i == AG_COEF_CENTER) ? 32'(AG_COEF_CENTER_RESET) : 32'h0;
    for (int i = 0; i < AG_NLVL; i++) shadow[AG_REG_LEVEL0+4*i] = 32'(AG_LEVEL_RESET[8*i+:8]);
    shadow[AG_REG_LOOP_GAIN] = 32'(AG_LOOP_GAIN_RESET);
    shadow[AG_REG_ADAPT] = 32'(AG_ADAPT_RESET);
    committed = shadow;
    enabled = 1'b0;
    pending = 1'b0;
  endfunction

  // writable bits of a mapped register
  static function logic [31:0] field_mask(int address);
    if (address >= AG_REG_COEF0 && address < AG_REG_COEF0 + 4 * AG_NTAP) return 32'h3FF;
    if (address >= AG_REG_LEVEL0 && address < AG_REG_LEVEL0 + 4 * AG_NLVL) return 32'hFF;
    case (address)
      AG_REG_LOOP_GAIN: return 32'hFF_FFFF;
      AG_REG_ADAPT: return 32'h3FF;
      AG_REG_TARGET: return 32'hF_FFFF;
      AG_REG_DCO_INIT, AG_REG_DCO_MIN, AG_REG_DCO_MAX: return 32'h3FFF;
      AG_REG_DEFECT_LEVEL: return 32'hFFFF;
      AG_REG_NCO_INIT, AG_REG_NCO_MAX: return 32'hFFFF;
      AG_REG_PREFILTER: return 32'h1;
      AG_REG_QUAL_WINDOW: return 32'h1F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  static function logic [31:0] merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strobe,
                                     logic [31:0] mask);
    logic [31:0] bytes;
    for (int i = 0; i < 4; i++) bytes[8*i+:8] = {8{strobe[i]}};
    return (old_value & ~(bytes & mask)) | (data & bytes & mask);
  endfunction

  static function bit is_shadow(int address);
    return (address >= AG_REG_COEF0 && address < AG_REG_COEF0 + 4 * AG_NTAP) ||
        (address >= AG_REG_LEVEL0 && address < AG_REG_LEVEL0 + 4 * AG_NLVL) ||
        address == AG_REG_LOOP_GAIN || address == AG_REG_ADAPT;
  endfunction

  static function bit is_static(int address);
    return address >= AG_REG_TARGET && address <= AG_REG_QUAL_WINDOW;
  endfunction

  static function bit is_snapshot(int address);
    return (address >= AG_REG_SNAP_COEF0 && address < AG_REG_SNAP_COEF0 + 4 * AG_NTAP) ||
        (address >= AG_REG_SNAP_LEVEL0 && address <= AG_REG_SNAP_QUAL_SUM);
  endfunction

  static function bit is_status(int address);
    return address == AG_REG_ID || address == AG_REG_VERSION || address == AG_REG_HWCFG ||
        address == AG_REG_COMMIT_STATUS || address == AG_REG_COMMIT_WORD ||
        address == AG_REG_WORD_COUNT || address == AG_REG_LOCK_WORDS || address == AG_REG_STATUS ||
        address == AG_REG_QUAL_SUM || address == AG_REG_QUAL_COUNT ||
        address == AG_REG_SNAP_STATUS || is_snapshot(address);
  endfunction

  // counters in the bit order of CNT_CLEAR
  static function logic [11:0] counter_address(int index);
    case (index)
      AG_CC_DROP: return AG_REG_CNT_DROP;
      AG_CC_DEFECT: return AG_REG_CNT_DEFECT;
      AG_CC_REPAIR: return AG_REG_CNT_REPAIR;
      AG_CC_SYNC_MISS: return AG_REG_CNT_SYNC_MISS;
      default: return AG_REG_CNT_LOCK_LOSS;
    endcase
  endfunction

  static function bit is_counter(int address);
    for (int i = 0; i < AG_NCNT; i++) if (address == int'(counter_address(i))) return 1'b1;
    return 1'b0;
  endfunction

  static function bit is_mapped(int address);
    return is_shadow(address) || is_static(address) || is_status(address) || is_counter(address) ||
        address == AG_REG_CTRL || address == AG_REG_COMMIT || address == AG_REG_STICKY ||
        address == AG_REG_INT_STATUS || address == AG_REG_INT_ENABLE ||
        address == AG_REG_CNT_CLEAR || address == AG_REG_SNAP_CTRL;
  endfunction

  // groups of a commit mask copied from the shadow bank
  function void commit(logic [3:0] mask);
    foreach (shadow[address]) begin
      int group;
      group = group_of(address);
      if (mask[group]) committed[address] = shadow[address];
    end
  endfunction

  static function int group_of(int address);
    if (address >= AG_REG_COEF0 && address < AG_REG_COEF0 + 4 * AG_NTAP) return AG_GRP_COEF;
    if (address >= AG_REG_LEVEL0 && address < AG_REG_LEVEL0 + 4 * AG_NLVL) return AG_GRP_LEVEL;
    if (address == AG_REG_LOOP_GAIN) return AG_GRP_LOOP;
    return AG_GRP_ADAPT;
  endfunction

  // STATIC CONFIGURATION AND COMMITTED BANK as flat lists for the model
  function ag_vec_t static_list();
    ag_vec_t values;
    for (int address = AG_REG_TARGET; address <= AG_REG_QUAL_WINDOW; address += 4)
    values.push_back(longint'(static_value[address]));
    return values;
  endfunction

  function ag_vec_t bank_list(bit shadow_copy);
    ag_vec_t values;
    for (int i = 0; i < AG_NTAP; i++)
    values.push_back(signed_field(
                     shadow_copy ? shadow[AG_REG_COEF0+4*i] : committed[AG_REG_COEF0+4*i], AG_COEF_W
                     ));
    for (int i = 0; i < AG_NLVL; i++)
    values.push_back(signed_field(
                     shadow_copy ? shadow[AG_REG_LEVEL0+4*i] : committed[AG_REG_LEVEL0+4*i], AG_LW
                     ));
    values.push_back(
        longint'(shadow_copy ? shadow[AG_REG_LOOP_GAIN] : committed[AG_REG_LOOP_GAIN]));
    values.push_back(longint'(shadow_copy ? shadow[AG_REG_ADAPT] : committed[AG_REG_ADAPT]));
    return values;
  endfunction

  static function longint signed_field(logic [31:0] value, int width);
    longint result;
    result = longint'(value & ((32'h1 << width) - 1));
    if (value[width-1]) result = result - (64'sd1 <<< width);
    return result;
  endfunction
endclass
