// Register map model

// Waive the file name check: the classes live in the package that names this file
// verilator lint_off DECLFILENAME

package amq_reg_model_pkg;

  import amq_pkg::*;

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_A
  } access_e;

  // One register of the map
  class amq_reg_info;
    // Waive the unused check: these fields are read through handles from outside the class
    // verilator lint_off UNUSEDSIGNAL
    string name;
    logic [APB_ADDR_W-1:0] address;
    access_e access;
    logic [31:0] reset_value;
    logic [31:0] field_mask;
    logic [31:0] action_mask;
    bit reset_known;
    bit hardware_driven;
    logic [31:0] mirror;
    // verilator lint_on UNUSEDSIGNAL

    function new(string register_name, logic [APB_ADDR_W-1:0] offset, access_e kind,
                 logic [31:0] fields, logic [31:0] reset_data, bit known, bit from_hardware,
                 logic [31:0] actions);
      name = register_name;
      address = offset;
      access = kind;
      field_mask = fields;
      reset_value = reset_data;
      reset_known = known;
      hardware_driven = from_hardware;
      action_mask = actions;
      mirror = reset_data;
    endfunction

    function bit writable();
      return access != ACCESS_RO;
    endfunction
  endclass

  // Expected outcome of one access
  typedef struct {
    bit error;
    logic [31:0] data;
    logic [31:0] compare_mask;
  } apb_expect_t;

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  class amq_reg_model;
    amq_reg_info registers[$];
    amq_reg_info by_address[int];

    function new();
      build();
      reset();
    endfunction

    local function void define(string name, logic [APB_ADDR_W-1:0] address, access_e access,
                               logic [31:0] field_mask, logic [31:0] reset_value,
                               bit reset_known = 1, bit hardware_driven = 0,
                               logic [31:0] action_mask = 0);
      amq_reg_info info = new(
          name, address, access, field_mask, reset_value, reset_known, hardware_driven, action_mask
      );
      registers.push_back(info);
      by_address[int'(address)] = info;
    endfunction

    // Fill the map from the field tables
    local function void build();
      // Identification, control and status
      define("ID", REG_ID, ACCESS_RO, 32'hFFFF_FFFF, ID_VALUE);
      define("CTRL", REG_CTRL, ACCESS_RW, 32'h0000_01FF, 32'h0000_01F9, 1, 0, 32'h0001_0000);
      define("STATUS", REG_STATUS, ACCESS_RO, 32'h0000_3FF7, 32'h0000_2000, 1, 1);
      define("MSE", REG_MSE, ACCESS_RO, 32'h0000_FFFF, 32'h0000_FFFF, 1, 1);
      define("GAIN_PHASE", REG_GAIN_PHASE, ACCESS_RO, 32'h0000_7F1F, 32'(PGA_RESET), 1, 1);
      define("LEVEL", REG_LEVEL, ACCESS_RO, 32'h0000_1FFF, 0, 0, 1);
      define("TAP_MASK", REG_TAP_MASK, ACCESS_RO, 32'h03FF_FFFF, 0, 0, 1);
      define("TONE_STATUS", REG_TONE_STATUS, ACCESS_RO, 32'h0001_0707, 0, 1, 1);
      define("TONE0_FREQ", REG_TONE0_FREQ, ACCESS_RO, 32'h00FF_FFFF, 0, 1, 1);
      define("TONE1_FREQ", REG_TONE1_FREQ, ACCESS_RO, 32'h00FF_FFFF, 0, 1, 1);
      define("SAT_FLAGS", REG_SAT_FLAGS, ACCESS_W1C, 32'h0000_01FF, 0, 1, 1);
      define("IRQ_STATUS", REG_IRQ_STATUS, ACCESS_W1C, 32'h0000_03FF, 0, 1, 1);
      define("IRQ_ENABLE", REG_IRQ_ENABLE, ACCESS_RW, 32'h0000_03FF, 0);
      define("BETA", REG_BETA, ACCESS_RO, 32'h0000_03FF, 0, 0, 1);
      define("TAP_WRITE", REG_TAP_WRITE, ACCESS_RW, 32'h001F_3FFF, 0);

      // Shadow capture
      define("SHADOW_CTRL", REG_SHADOW_CTRL, ACCESS_A, 32'h0, 0, 1, 0, 32'h0000_0001);
      define("SHADOW_LEVEL", REG_SHADOW_LEVEL, ACCESS_RO, 32'h0000_1FFF, 0, 1, 1);
      define("SHADOW_MSE", REG_SHADOW_MSE, ACCESS_RO, 32'h0000_FFFF, 0, 1, 1);
      define("SHADOW_TONE0_FREQ", REG_SHADOW_TONE0_FREQ, ACCESS_RO, 32'h00FF_FFFF, 0, 1, 1);
      define("SHADOW_TONE0_W", REG_SHADOW_TONE0_W, ACCESS_RO, 32'hFFFF_FFFF, 0, 1, 1);
      define("SHADOW_TONE1_FREQ", REG_SHADOW_TONE1_FREQ, ACCESS_RO, 32'h00FF_FFFF, 0, 1, 1);
      define("SHADOW_TONE1_W", REG_SHADOW_TONE1_W, ACCESS_RO, 32'hFFFF_FFFF, 0, 1, 1);
      for (int k = 0; k < FFE_TAPS; k++)
      define($sformatf("SHADOW_FFE%0d", k), REG_SHADOW_FFE + 12'(4 * k), ACCESS_RO, 32'hFFFF_FFFF,
             0, 1, 1);
      for (int k = 1; k <= DFE_TAPS; k++)
      define($sformatf("SHADOW_DFE%0d", k), REG_SHADOW_DFE + 12'(4 * (k - 1)), ACCESS_RO,
             32'hFFFF_FFFF, 0, 1, 1);

      // Step sizes and loop settings
      define("MU_FFE", REG_MU_FFE, ACCESS_RW, 32'h0000_1F1F, 32'h0000_0D09);
      define("MU_DFE", REG_MU_DFE, ACCESS_RW, 32'h0000_1F1F, 32'h0000_0D09);
      define("MU_LEVEL", REG_MU_LEVEL, ACCESS_RW, 32'h0000_1F1F, 32'h0000_0D09);
      define("MU_BLW", REG_MU_BLW, ACCESS_RW, 32'h001F_1F1F, 32'h000A_0808);
      define("MU_RFI", REG_MU_RFI, ACCESS_RW, 32'h001F_1F1F, 32'h0010_0805);
      define("TR_GAIN", REG_TR_GAIN, ACCESS_RW, 32'h1F1F_1F1F, 32'h1308_0E06);
      define("RFI_PLL", REG_RFI_PLL, ACCESS_RW, 32'h1F1F_1F1F, 32'h140C_110A);
      define("DECIM", REG_DECIM, ACCESS_RW, 32'h0000_00FF, 32'd16);
      define("TR_LIMIT", REG_TR_LIMIT, ACCESS_RW, 32'h0000_00FF, 32'd16);
      define("TR_HOLD", REG_TR_HOLD, ACCESS_RW, 32'h0000_FFFF, 32'(LATENCY + 16));
      define("OFFSET_CFG", REG_OFFSET_CFG, ACCESS_RW, 32'h0000_001F, 32'd16);

      // Sequencer thresholds and dwells
      define("MSE_HANDOVER", REG_MSE_HANDOVER, ACCESS_RW, 32'h0000_FFFF, 32'd6554);
      define("MSE_LOCK", REG_MSE_LOCK, ACCESS_RW, 32'h0000_FFFF, 32'd2621);
      define("MSE_ALARM", REG_MSE_ALARM, ACCESS_RW, 32'h0000_FFFF, 32'd8250);
      define("MSE_CFG", REG_MSE_CFG, ACCESS_RW, 32'h0000_000F, 32'd8);
      define("HANDOVER_DWELL", REG_HANDOVER_DWELL, ACCESS_RW, 32'h000F_FFFF, 32'd4096);
      define("LOCK_DWELL", REG_LOCK_DWELL, ACCESS_RW, 32'h000F_FFFF, 32'd8192);
      define("ALARM_DWELL", REG_ALARM_DWELL, ACCESS_RW, 32'h000F_FFFF, 32'd65536);
      define("BLIND_TIMEOUT", REG_BLIND_TIMEOUT, ACCESS_RW, 32'h000F_FFFF, 32'd49152);
      define("SETTLE_DWELL", REG_SETTLE_DWELL, ACCESS_RW, 32'h000F_FFFF, 32'd32768);
      define("PRUNE_THR", REG_PRUNE_THR, ACCESS_RW, 32'h000F_0F0F, 32'h0001_0507);
      define("PRUNE_GUARD", REG_PRUNE_GUARD, ACCESS_RW, 32'h000F_FFFF, 32'h000C_0080);
      define("PRUNE_WINDOW", REG_PRUNE_WINDOW, ACCESS_RW, 32'h000F_FFFF, 32'd16384);
      define("PRUNE_SETTLE", REG_PRUNE_SETTLE, ACCESS_RW, 32'h000F_FFFF, 32'd4096);
      define("PRESET_CLASS", REG_PRESET_CLASS, ACCESS_RW, 32'h311F_1F1F, 32'h0007_0604);
      define("ACTIVITY", REG_ACTIVITY, ACCESS_RW, 32'h0FFF_FFFF, 32'h0100_0800);

      // Front end
      define("AGC_TARGET", REG_AGC_TARGET, ACCESS_RW, 32'h0000_00FF, 32'd18);
      define("AGC_DEADBAND", REG_AGC_DEADBAND, ACCESS_RW, 32'h0000_FFFF, 32'h0000_0A03);
      define("AGC_WINDOW", REG_AGC_WINDOW, ACCESS_RW, 32'h0000_00FF, 32'h0000_0048);
      define("AGC_CLIP", REG_AGC_CLIP, ACCESS_RW, 32'h0000_00FF, 32'd4);
      define("SD_THRESHOLD", REG_SD_THRESHOLD, ACCESS_RW, 32'h0000_FFFF, 32'd1024);
      define("SD_DWELL", REG_SD_DWELL, ACCESS_RW, 32'h0000_FFFF, 32'd2048);
      define("ERASE_ABS", REG_ERASE_ABS, ACCESS_RW, 32'h0000_1FFF, 32'd512);
      define("ERASE_CFG", REG_ERASE_CFG, ACCESS_RW, 32'h0000_FF0F, 32'h0000_0806);
      define("RUN_CFG", REG_RUN_CFG, ACCESS_RW, 32'h0000_0FFF, 32'h0000_03E0);
      define("RUN_HOLDOFF", REG_RUN_HOLDOFF, ACCESS_RW, 32'h0000_FFFF, 32'd1024);
      define("BLW_CORNER", REG_BLW_CORNER, ACCESS_RW, 32'h0000_1F1F, 32'h0000_0A08);
      define("BLW_GAIN", REG_BLW_GAIN, ACCESS_RO, 32'h0000_FFFF, 32'h0000_1000, 1, 1);
      define("BLW_TRIM", REG_BLW_TRIM, ACCESS_RO, 32'h0000_FFFF, 0, 1, 1);

      // Tone cells and acquisition
      define("RFI_DET_THR", REG_RFI_DET_THR, ACCESS_RW, 32'h0000_FFFF, 32'd32);
      define("RFI_REL_THR", REG_RFI_REL_THR, ACCESS_RW, 32'h0000_FFFF, 32'd16);
      define("RFI_REL_DWELL", REG_RFI_REL_DWELL, ACCESS_RW, 32'h0000_FFFF, 32'd2048);
      define("RFI_PULLIN_TIMEOUT", REG_RFI_PULLIN_TIMEOUT, ACCESS_RW, 32'h000F_FFFF, 32'd16384);
      define("RFI_DUP_DIST", REG_RFI_DUP_DIST, ACCESS_RW, 32'h0000_FFFF, 32'd293);
      define("RFI_DUP_DWELL", REG_RFI_DUP_DWELL, ACCESS_RW, 32'h000F_FFFF, 32'd16384);
      define("RFI_PHASE_THR", REG_RFI_PHASE_THR, ACCESS_RW, 32'h0000_0FFF, 32'd256);
      define("ACQ_CFG", REG_ACQ_CFG, ACCESS_RW, 32'h0000_73F7, 32'h0000_10C1);
      define("ACQ_DET_THR", REG_ACQ_DET_THR, ACCESS_RW, 32'h00FF_FFFF, 32'd2048);
      define("ACQ_REST", REG_ACQ_REST, ACCESS_RW, 32'h0000_FFFF, 32'd1024);

      // Signal loss
      define("ORDER_LIMIT", REG_ORDER_LIMIT, ACCESS_RW, 32'h0000_0FFF, 32'd64);
      define("LOSS_DWELL", REG_LOSS_DWELL, ACCESS_RW, 32'h000F_FFFF, 32'd81920);
      define("ACTIVITY_MAX", REG_ACTIVITY_MAX, ACCESS_RW, 32'h0000_0FFF, 32'd1792);
      define("RFI_CONFIRM", REG_RFI_CONFIRM, ACCESS_RW, 32'h000F_FFFF, 32'd4096);
      define("RFI_FREEZE", REG_RFI_FREEZE, ACCESS_RW, 32'h000F_FFFF, 32'd8192);
      define("RFI_CROSS", REG_RFI_CROSS, ACCESS_RW, 32'h0000_FFFF, 32'd10430);
      define("RFI_CROSS_PLL", REG_RFI_CROSS_PLL, ACCESS_RW, 32'h001F_1F1F, 32'h000C_1810);
      define("LOSS_HOLDOFF", REG_LOSS_HOLDOFF, ACCESS_RW, 32'h000F_FFFF, 32'd65536);
      define("ALARM_RELEASE", REG_ALARM_RELEASE, ACCESS_RW, 32'h000F_FFFF, 32'd4096);
    endfunction

    function void reset();
      foreach (registers[i]) registers[i].mirror = registers[i].reset_value;
    endfunction

    function bit mapped(logic [APB_ADDR_W-1:0] address);
      return lookup(address) != null;
    endfunction

    // Look a register up by its word address
    function amq_reg_info lookup(logic [APB_ADDR_W-1:0] address);
      logic [APB_ADDR_W-1:0] word = address & ~APB_ADDR_W'(3);
      int key = int'(word);
      if (!by_address.exists(key)) return null;
      return by_address[key];
    endfunction

    // Predict a read; fields that hardware drives are compared only when exact is set
    function apb_expect_t predict_read(logic [APB_ADDR_W-1:0] address, bit exact = 0);
      apb_expect_t expect_read;
      amq_reg_info info = lookup(address);

      if (info == null) begin
        expect_read.error = 1;
        expect_read.data = 0;
        expect_read.compare_mask = 32'hFFFF_FFFF;
        return expect_read;
      end
      expect_read.error = 0;
      expect_read.data  = info.mirror & info.field_mask;
      if (!info.hardware_driven || exact) expect_read.compare_mask = 32'hFFFF_FFFF;
      else expect_read.compare_mask = ~info.field_mask;
      return expect_read;
    endfunction

    // Predict a write and update the mirror
    function bit predict_write(logic [APB_ADDR_W-1:0] address, logic [31:0] data,
                               logic [3:0] strobe, bit tap_write_ok = 1);
      amq_reg_info info = lookup(address);
      logic [31:0] bytes = strobe_mask(strobe);

      if (info == null || info.access == ACCESS_RO) return 1;

      // Load a tap only with the index byte strobed, refused while adapting or past the last index
      if (info.address == REG_TAP_WRITE) begin
        if (!strobe[2]) return 0;
        if (!tap_write_ok || data[20:16] > 5'(TAP_BETA)) return 1;
        info.mirror = (info.mirror & ~bytes) | (data & bytes & info.field_mask);
        return 0;
      end

      case (info.access)
        ACCESS_RW: info.mirror = (info.mirror & ~bytes) | (data & bytes & info.field_mask);
        ACCESS_W1C: info.mirror = info.mirror & ~(data & bytes & info.field_mask);
        default: ;
      endcase
      return 0;
    endfunction

    // Seed a hardware-driven register with a value read back
    function void observe(logic [APB_ADDR_W-1:0] address, logic [31:0] data);
      amq_reg_info info = lookup(address);
      if (info != null) info.mirror = data & info.field_mask;
    endfunction

    // Expected tap write acceptance from the state and the freeze bit
    function bit tap_write_allowed(int state);
      bit freeze = by_address[int'(REG_CTRL)].mirror[2];
      return freeze || state == int'(ST_IDLE) || state == int'(ST_AGC) || state == int'(ST_MANUAL);
    endfunction
  endclass

endpackage
