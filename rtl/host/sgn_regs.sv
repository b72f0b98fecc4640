// AXI4-Lite register block with command staging, code RAM window and interrupts.
module sgn_regs
  import sgn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-LITE SLAVE
    input  logic [  AXIL_AW-1:0] i_s_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // Protection bits are ignored, because every register is open to every
    // access type.
    input  logic [          2:0] i_s_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 i_s_awvalid,
    output logic                 o_s_awready,
    input  logic [  AXIL_DW-1:0] i_s_wdata,
    input  logic [AXIL_DW/8-1:0] i_s_wstrb,
    input  logic                 i_s_wvalid,
    output logic                 o_s_wready,
    output logic [          1:0] o_s_bresp,
    output logic                 o_s_bvalid,
    input  logic                 i_s_bready,
    input  logic [  AXIL_AW-1:0] i_s_araddr,
    // verilator lint_off UNUSEDSIGNAL
    // Ignored for the same reason as the write protection bits.
    input  logic [          2:0] i_s_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 i_s_arvalid,
    output logic                 o_s_arready,
    output logic [  AXIL_DW-1:0] o_s_rdata,
    output logic [          1:0] o_s_rresp,
    output logic                 o_s_rvalid,
    input  logic                 i_s_rready,

    // CHANNEL COMMANDS
    output logic                         o_host_valid,
    output host_cmd_t                    o_host_cmd,
    input  logic                         i_host_ready,
    input  chan_gen_t [NUM_CHANNELS-1:0] i_ch_state,

    // CODE RAM WRITE
    output logic               o_code_we,
    output logic [CODE_AW-1:0] o_code_addr,
    output logic [CODE_DW-1:0] o_code_wdata,
    input  logic               i_code_wready,

    // CONFIGURATION
    output fe_cfg_t  o_fe_cfg,
    output dma_cfg_t o_dma_cfg,

    // STATUS
    input logic        [IDX_W-1:0] i_sample_idx,
    input logic        [     31:0] i_gap_count,
    input logic        [     31:0] i_gap_samples,
    input logic        [     31:0] i_dump_lost,
    input agc_stats_t              i_agc,
    input logic        [     31:0] i_agc_seq,
    input dma_status_t             i_dma_status,

    // INTERRUPTS
    input  logic [IRQ_W-1:0] i_irq_set,
    output logic             o_irq
);

  // ADDRESS MAP
  localparam logic [AXIL_AW-1:0] ADDR_ID = 16'h0000;
  localparam logic [AXIL_AW-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [AXIL_AW-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [AXIL_AW-1:0] ADDR_SAMPLE_INDEX_LO = 16'h0010;
  localparam logic [AXIL_AW-1:0] ADDR_SAMPLE_INDEX_HI = 16'h0014;
  localparam logic [AXIL_AW-1:0] ADDR_GAP_COUNT = 16'h0018;
  localparam logic [AXIL_AW-1:0] ADDR_GAP_SAMPLES = 16'h001C;
  localparam logic [AXIL_AW-1:0] ADDR_DUMP_LOST = 16'h0020;
  localparam logic [AXIL_AW-1:0] ADDR_STALL_LIMIT = 16'h0024;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_STATUS = 16'h0100;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_ENABLE = 16'h0104;
  localparam logic [AXIL_AW-1:0] ADDR_DC_CTRL = 16'h0200;
  localparam logic [AXIL_AW-1:0] ADDR_BLANK_CTRL = 16'h0204;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_CTRL = 16'h0208;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_SEQ = 16'h020C;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BIN0 = 16'h0210;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BIN1 = 16'h0214;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BIN2 = 16'h0218;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BIN3 = 16'h021C;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_SAT = 16'h0220;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BLANK = 16'h0224;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_POWER = 16'h0228;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BIN0 = 16'h0230;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BIN1 = 16'h0234;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BIN2 = 16'h0238;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BIN3 = 16'h023C;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_SAT = 16'h0240;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BLANK = 16'h0244;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_POWER = 16'h0248;
  localparam logic [AXIL_AW-1:0] ADDR_CMD = 16'h0400;
  localparam logic [AXIL_AW-1:0] ADDR_CMD_STATUS = 16'h0404;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_CTRL = 16'h0410;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_LEN = 16'h0414;
  localparam logic [AXIL_AW-1:0] ADDR_LFSR1_POLY = 16'h0418;
  localparam logic [AXIL_AW-1:0] ADDR_LFSR1_CTRL = 16'h041C;
  localparam logic [AXIL_AW-1:0] ADDR_LFSR2_POLY = 16'h0420;
  localparam logic [AXIL_AW-1:0] ADDR_LFSR2_CTRL = 16'h0424;
  localparam logic [AXIL_AW-1:0] ADDR_SPACING = 16'h0428;
  localparam logic [AXIL_AW-1:0] ADDR_SEC_CODE0 = 16'h0430;
  localparam logic [AXIL_AW-1:0] ADDR_SEC_CODE1 = 16'h0434;
  localparam logic [AXIL_AW-1:0] ADDR_SEC_CODE2 = 16'h0438;
  localparam logic [AXIL_AW-1:0] ADDR_SEC_CODE3 = 16'h043C;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_TARGET_FRAC = 16'h0440;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_TARGET_LO = 16'h0444;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_TARGET_HI = 16'h0448;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_PERIOD_FRAC = 16'h044C;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_PERIOD_INT = 16'h0450;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_EPOCH = 16'h0454;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_CARR_RATE = 16'h0458;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_CODE_RATE = 16'h045C;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_CODE_OFS = 16'h0460;
  localparam logic [AXIL_AW-1:0] ADDR_UPD_CARR_RATE = 16'h0470;
  localparam logic [AXIL_AW-1:0] ADDR_UPD_CODE_RATE = 16'h0474;
  localparam logic [AXIL_AW-1:0] ADDR_UPD_EPOCH = 16'h0478;
  localparam logic [AXIL_AW-1:0] ADDR_OFS_RATE = 16'h0480;
  localparam logic [AXIL_AW-1:0] ADDR_OFS_EPOCH = 16'h0484;
  localparam logic [AXIL_AW-1:0] ADDR_CH_STATE = 16'h0500;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_ADDR = 16'h0800;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_DATA_LO = 16'h0804;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_DATA_HI = 16'h0808;
  localparam logic [AXIL_AW-1:0] ADDR_DMA_CTRL = 16'h0900;
  localparam logic [AXIL_AW-1:0] ADDR_DMA_STATUS = 16'h0904;
  localparam logic [AXIL_AW-1:0] ADDR_RING_BASE_LO = 16'h0908;
  localparam logic [AXIL_AW-1:0] ADDR_RING_BASE_HI = 16'h090C;
  localparam logic [AXIL_AW-1:0] ADDR_RING_SIZE_LOG2 = 16'h0910;
  localparam logic [AXIL_AW-1:0] ADDR_RD_PTR = 16'h0914;
  localparam logic [AXIL_AW-1:0] ADDR_WR_PTR = 16'h0918;
  localparam logic [AXIL_AW-1:0] ADDR_REC_DROP = 16'h091C;
  localparam logic [AXIL_AW-1:0] ADDR_CORR_EN_LO = 16'h0920;
  localparam logic [AXIL_AW-1:0] ADDR_CORR_EN_HI = 16'h0924;

  localparam logic [AXIL_AW-1:0] WORD_ADDR_MASK = 16'hFFFC;
  localparam logic [AXIL_DW-1:0] ID_VALUE = 32'h5347_4E31;
  localparam logic [AXIL_DW-1:0] VERSION_VALUE = 32'h0001_0000;

  // Channel state words sit at ADDR_CH_STATE + 4 * channel.
  localparam int CH_STATE_WORD = int'(ADDR_CH_STATE) / 4;

  // PLAIN READ-WRITE REGISTERS
  localparam int RW_STALL_LIMIT = 0;
  localparam int RW_IRQ_ENABLE = 1;
  localparam int RW_CODE_CTRL = 2;
  localparam int RW_CODE_LEN = 3;
  localparam int RW_LFSR1_POLY = 4;
  localparam int RW_LFSR1_CTRL = 5;
  localparam int RW_LFSR2_POLY = 6;
  localparam int RW_LFSR2_CTRL = 7;
  localparam int RW_SPACING = 8;
  localparam int RW_SEC_CODE0 = 9;
  localparam int RW_ARM_TARGET_FRAC = 13;
  localparam int RW_ARM_TARGET_LO = 14;
  localparam int RW_ARM_TARGET_HI = 15;
  localparam int RW_ARM_PERIOD_FRAC = 16;
  localparam int RW_ARM_PERIOD_INT = 17;
  localparam int RW_ARM_EPOCH = 18;
  localparam int RW_ARM_CARR_RATE = 19;
  localparam int RW_ARM_CODE_RATE = 20;
  localparam int RW_ARM_CODE_OFS = 21;
  localparam int RW_UPD_CARR_RATE = 22;
  localparam int RW_UPD_CODE_RATE = 23;
  localparam int RW_UPD_EPOCH = 24;
  localparam int RW_OFS_RATE = 25;
  localparam int RW_OFS_EPOCH = 26;
  localparam int RW_CODE_DATA_LO = 27;
  localparam int RW_DMA_CTRL = 28;
  localparam int RW_RING_BASE_LO = 29;
  localparam int RW_RING_BASE_HI = 30;
  localparam int RW_RD_PTR = 31;
  localparam int RW_CORR_EN_LO = 32;
  localparam int RW_CORR_EN_HI = 33;
  localparam int NUM_RW = 34;

  localparam logic [AXIL_AW-1:0] RW_ADDR[NUM_RW] = '{
      ADDR_STALL_LIMIT,
      ADDR_IRQ_ENABLE,
      ADDR_CODE_CTRL,
      ADDR_CODE_LEN,
      ADDR_LFSR1_POLY,
      ADDR_LFSR1_CTRL,
      ADDR_LFSR2_POLY,
      ADDR_LFSR2_CTRL,
      ADDR_SPACING,
      ADDR_SEC_CODE0,
      ADDR_SEC_CODE1,
      ADDR_SEC_CODE2,
      ADDR_SEC_CODE3,
      ADDR_ARM_TARGET_FRAC,
      ADDR_ARM_TARGET_LO,
      ADDR_ARM_TARGET_HI,
      ADDR_ARM_PERIOD_FRAC,
      ADDR_ARM_PERIOD_INT,
      ADDR_ARM_EPOCH,
      ADDR_ARM_CARR_RATE,
      ADDR_ARM_CODE_RATE,
      ADDR_ARM_CODE_OFS,
      ADDR_UPD_CARR_RATE,
      ADDR_UPD_CODE_RATE,
      ADDR_UPD_EPOCH,
      ADDR_OFS_RATE,
      ADDR_OFS_EPOCH,
      ADDR_CODE_DATA_LO,
      ADDR_DMA_CTRL,
      ADDR_RING_BASE_LO,
      ADDR_RING_BASE_HI,
      ADDR_RD_PTR,
      ADDR_CORR_EN_LO,
      ADDR_CORR_EN_HI
  };

  // Writable bits, the others read as zero
  localparam logic [AXIL_DW-1:0] RW_MASK[NUM_RW] = '{
      32'h0000_FFFF,
      32'h0000_00FF,
      32'h007F_0007,
      32'h07FF_3FFF,
      32'hFFFF_FFFF,
      32'hBFFF_000F,
      32'hFFFF_FFFF,
      32'hBFFF_000F,
      32'h01FF_01FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h007F_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0003,
      32'hFFFF_FFE0,
      32'h0000_00FF,
      32'hFFFF_FFE0,
      32'hFFFF_FFFF,
      32'h0FFF_FFFF
  };

  localparam logic [AXIL_DW-1:0] STALL_LIMIT_RESET = 32'd64;

  // CLAMPED REGISTER FIELDS
  typedef struct packed {
    logic [19:0] rsvd1;
    logic [3:0]  k_l5;
    logic [3:0]  k_l1;
    logic [1:0]  rsvd0;
    logic        en_l5;
    logic        en_l1;
  } dc_ctrl_t;

  typedef struct packed {
    logic [7:0] rsvd2;
    logic [7:0] hold;
    logic [6:0] rsvd1;
    logic [4:0] run;
    logic [1:0] rsvd0;
    logic       en_l5;
    logic       en_l1;
  } blank_ctrl_t;

  localparam int DC_K_MIN = 1;
  localparam int BLANK_R_MIN = 1;
  localparam int BLANK_R_MAX = 16;
  localparam int AGC_LOG2_MIN = 4;
  localparam int AGC_LOG2_MAX = 24;
  localparam int AGC_LOG2_RESET = 16;
  localparam int RING_LOG2_MIN = 6;
  localparam int RING_LOG2_MAX = 30;
  localparam int RING_LOG2_RESET = 12;

  // STATUS BITS
  localparam int STATUS_TIME_LOST = 0;
  localparam int STATUS_STALLED = 1;
  localparam int CMD_OP_LSB = 8;

  // Merges a write into an old value under the byte strobes.
  function automatic logic [AXIL_DW-1:0] merge_strobes(input logic [AXIL_DW-1:0] old_value,
                                                       input logic [AXIL_DW-1:0] new_value,
                                                       input logic [AXIL_DW/8-1:0] strobes);
    logic [AXIL_DW-1:0] merged;
    for (int byte_idx = 0; byte_idx < AXIL_DW / 8; byte_idx++) begin
      merged[byte_idx*8+:8] = strobes[byte_idx] ? new_value[byte_idx*8+:8] :
          old_value[byte_idx*8+:8];
    end
    return merged;
  endfunction

  function automatic logic [4:0] clamp5(input logic [4:0] value, input int low, input int high);
    logic [4:0] result;
    if (int'(value) < low) begin
      result = 5'(low);
    end else if (int'(value) > high) begin
      result = 5'(high);
    end else begin
      result = value;
    end
    return result;
  endfunction

  // WRITE CHANNEL
  logic                        aw_full_r;
  logic        [  AXIL_AW-1:0] aw_addr_r;
  logic                        w_full_r;
  logic        [  AXIL_DW-1:0] w_data_r;
  logic        [AXIL_DW/8-1:0] w_strb_r;
  logic                        bvalid_r;
  logic        [          1:0] bresp_r;
  logic                        aw_fire;
  logic                        w_fire;
  logic                        wr_block;
  logic                        wr_go;
  logic        [  AXIL_AW-1:0] wr_addr;
  logic        [  AXIL_DW-1:0] wr_data;
  logic        [AXIL_DW/8-1:0] wr_strb;
  logic        [  AXIL_AW-1:0] wr_word_addr;
  logic                        wr_mapped;

  // READ CHANNEL
  logic                        ar_pend_r;
  logic                        ar_sample_r;
  logic        [  AXIL_AW-1:0] ar_addr_r;
  logic                        rvalid_r;
  logic        [  AXIL_DW-1:0] rdata_r;
  logic        [          1:0] rresp_r;
  logic                        ar_fire;
  logic        [  AXIL_DW-1:0] rd_value;
  logic                        rd_mapped;
  logic        [  AXIL_AW-1:0] rd_word_addr;

  // REGISTER STATE
  logic        [  AXIL_DW-1:0] rw_r              [NUM_RW];
  logic        [  AXIL_DW-1:0] rw_nxt            [NUM_RW];
  dc_ctrl_t                    dc_ctrl_r;
  dc_ctrl_t                    dc_ctrl_nxt;
  blank_ctrl_t                 blank_ctrl_r;
  blank_ctrl_t                 blank_ctrl_nxt;
  logic        [          4:0] agc_log2_r;
  logic        [          4:0] agc_log2_nxt;
  logic        [          4:0] ring_log2_r;
  logic        [          4:0] ring_log2_nxt;
  logic        [  CODE_AW-1:0] code_addr_reg_r;
  logic        [  CODE_AW-1:0] code_addr_reg_nxt;
  logic        [    IRQ_W-1:0] irq_status_r;
  logic        [    IRQ_W-1:0] irq_status_nxt;
  logic                        irq_r;
  logic                        time_lost_r;
  logic                        time_lost_nxt;
  logic                        stalled_r;
  logic        [    IDX_W-1:0] idx_seen_r;
  logic        [         15:0] sample_hi_r;

  // COMMAND AND CODE WRITE STATE
  logic                        cmd_busy_r;
  host_cmd_t                   host_cmd_r;
  host_cmd_t                   host_cmd_nxt;
  logic                        cmd_issue;
  logic        [  AXIL_DW-1:0] cmd_word;
  cmd_op_e                     cmd_op;
  logic        [     CH_W-1:0] cmd_ch;
  logic                        code_busy_r;
  logic        [  CODE_AW-1:0] code_addr_r;
  logic        [  CODE_DW-1:0] code_wdata_r;
  logic                        code_taken;
  logic                        code_issue;

  // AXI WRITE ACCEPTANCE
  // Writes stay blocked while a command or a code RAM word is waiting, so a
  // second CMD write cannot overtake the first and CODE_ADDR stays in order.
  assign wr_block = cmd_busy_r || code_busy_r;
  assign o_s_awready = i_rst_n && !aw_full_r && !bvalid_r && !wr_block;
  assign o_s_wready = i_rst_n && !w_full_r && !bvalid_r && !wr_block;
  assign aw_fire = i_s_awvalid && o_s_awready;
  assign w_fire = i_s_wvalid && o_s_wready;
  // A write takes effect the cycle after both halves are held, so no port
  // input reaches the register enables.
  assign wr_go = aw_full_r && w_full_r;
  assign wr_addr = aw_addr_r;
  assign wr_data = w_data_r;
  assign wr_strb = w_strb_r;
  assign wr_word_addr = wr_addr & WORD_ADDR_MASK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
    end else begin
      aw_full_r <= (aw_full_r || aw_fire) && !wr_go;
      w_full_r  <= (w_full_r || w_fire) && !wr_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_addr_r <= i_s_awaddr;
    end
    if (w_fire) begin
      w_data_r <= i_s_wdata;
      w_strb_r <= i_s_wstrb;
    end
  end

  // ADDRESS DECODE
  function automatic logic addr_mapped(input logic [AXIL_AW-1:0] word_addr);
    logic hit;
    hit = 1'b0;
    for (int reg_idx = 0; reg_idx < NUM_RW; reg_idx++) begin
      hit |= (word_addr == RW_ADDR[reg_idx]);
    end
    case (word_addr)
      ADDR_ID, ADDR_VERSION, ADDR_STATUS, ADDR_SAMPLE_INDEX_LO, ADDR_SAMPLE_INDEX_HI,
          ADDR_GAP_COUNT, ADDR_GAP_SAMPLES, ADDR_DUMP_LOST, ADDR_IRQ_STATUS, ADDR_DC_CTRL,
          ADDR_BLANK_CTRL, ADDR_AGC_CTRL, ADDR_AGC_SEQ, ADDR_AGC_L1_BIN0, ADDR_AGC_L1_BIN1,
          ADDR_AGC_L1_BIN2, ADDR_AGC_L1_BIN3, ADDR_AGC_L1_SAT, ADDR_AGC_L1_BLANK,
          ADDR_AGC_L1_POWER, ADDR_AGC_L5_BIN0, ADDR_AGC_L5_BIN1, ADDR_AGC_L5_BIN2,
          ADDR_AGC_L5_BIN3, ADDR_AGC_L5_SAT, ADDR_AGC_L5_BLANK, ADDR_AGC_L5_POWER, ADDR_CMD,
          ADDR_CMD_STATUS, ADDR_CODE_ADDR, ADDR_CODE_DATA_HI, ADDR_DMA_STATUS,
          ADDR_RING_SIZE_LOG2, ADDR_WR_PTR, ADDR_REC_DROP:
      hit = 1'b1;
      default: ;
    endcase
    if (int'(word_addr[AXIL_AW-1:2]) >= CH_STATE_WORD &&
        int'(word_addr[AXIL_AW-1:2]) < CH_STATE_WORD + NUM_CHANNELS) begin
      hit = 1'b1;
    end
    return hit;
  endfunction

  assign wr_mapped = addr_mapped(wr_word_addr);

  // REGISTER WRITES
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Only the low bits of the merged word hold the code RAM address.
    logic [AXIL_DW-1:0] merged;
    // verilator lint_on UNUSEDSIGNAL

    for (int reg_idx = 0; reg_idx < NUM_RW; reg_idx++) begin
      rw_nxt[reg_idx] = rw_r[reg_idx];
      if (wr_go && wr_word_addr == RW_ADDR[reg_idx]) begin
        rw_nxt[reg_idx] = merge_strobes(rw_r[reg_idx], wr_data, wr_strb) & RW_MASK[reg_idx];
      end
    end

    dc_ctrl_nxt = dc_ctrl_r;
    if (wr_go && wr_word_addr == ADDR_DC_CTRL) begin
      dc_ctrl_nxt = merge_strobes(dc_ctrl_r, wr_data, wr_strb);
      dc_ctrl_nxt.rsvd0 = '0;
      dc_ctrl_nxt.rsvd1 = '0;
      if (dc_ctrl_nxt.k_l1 == '0) dc_ctrl_nxt.k_l1 = 4'(DC_K_MIN);
      if (dc_ctrl_nxt.k_l5 == '0) dc_ctrl_nxt.k_l5 = 4'(DC_K_MIN);
    end

    blank_ctrl_nxt = blank_ctrl_r;
    if (wr_go && wr_word_addr == ADDR_BLANK_CTRL) begin
      blank_ctrl_nxt = merge_strobes(blank_ctrl_r, wr_data, wr_strb);
      blank_ctrl_nxt.rsvd0 = '0;
      blank_ctrl_nxt.rsvd1 = '0;
      blank_ctrl_nxt.rsvd2 = '0;
      blank_ctrl_nxt.run = clamp5(blank_ctrl_nxt.run, BLANK_R_MIN, BLANK_R_MAX);
    end

    agc_log2_nxt = agc_log2_r;
    if (wr_go && wr_word_addr == ADDR_AGC_CTRL && wr_strb[0]) begin
      agc_log2_nxt = clamp5(wr_data[4:0], AGC_LOG2_MIN, AGC_LOG2_MAX);
    end

    ring_log2_nxt = ring_log2_r;
    if (wr_go && wr_word_addr == ADDR_RING_SIZE_LOG2 && wr_strb[0]) begin
      ring_log2_nxt = clamp5(wr_data[4:0], RING_LOG2_MIN, RING_LOG2_MAX);
    end

    merged = merge_strobes(AXIL_DW'(code_addr_reg_r), wr_data, wr_strb);
    code_addr_reg_nxt = code_addr_reg_r;
    if (wr_go && wr_word_addr == ADDR_CODE_ADDR) begin
      code_addr_reg_nxt = merged[CODE_AW-1:0];
    end else if (code_issue) begin
      code_addr_reg_nxt = code_addr_reg_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int reg_idx = 0; reg_idx < NUM_RW; reg_idx++) begin
        rw_r[reg_idx] <= (reg_idx == RW_STALL_LIMIT) ? STALL_LIMIT_RESET : '0;
      end
      dc_ctrl_r <= '{k_l1: 4'(DC_K_MIN), k_l5: 4'(DC_K_MIN), default: '0};
      blank_ctrl_r <= '{run: 5'(BLANK_R_MIN), default: '0};
      agc_log2_r <= 5'(AGC_LOG2_RESET);
      ring_log2_r <= 5'(RING_LOG2_RESET);
      code_addr_reg_r <= '0;
    end else begin
      rw_r <= rw_nxt;
      dc_ctrl_r <= dc_ctrl_nxt;
      blank_ctrl_r <= blank_ctrl_nxt;
      agc_log2_r <= agc_log2_nxt;
      ring_log2_r <= ring_log2_nxt;
      code_addr_reg_r <= code_addr_reg_nxt;
    end
  end

  // INTERRUPT AND STATUS BITS
  // A hardware set in the same cycle as a host clear leaves the bit set.
  always_comb begin
    logic [AXIL_DW-1:0] clear_bits;
    clear_bits = merge_strobes('0, wr_data, wr_strb);

    irq_status_nxt = irq_status_r;
    if (wr_go && wr_word_addr == ADDR_IRQ_STATUS) begin
      irq_status_nxt = irq_status_r & ~clear_bits[IRQ_W-1:0];
    end
    irq_status_nxt |= i_irq_set;

    time_lost_nxt = time_lost_r;
    if (wr_go && wr_word_addr == ADDR_STATUS && clear_bits[STATUS_TIME_LOST]) begin
      time_lost_nxt = 1'b0;
    end
    time_lost_nxt |= i_irq_set[IRQ_TIME_LOST];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
      time_lost_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r <= |(irq_status_nxt & rw_nxt[RW_IRQ_ENABLE][IRQ_W-1:0]);
      time_lost_r <= time_lost_nxt;
    end
  end

  assign o_irq = irq_r;

  // STALL STATE
  // The stall watchdog only pulses, so the live flag holds until the sample
  // index moves again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r  <= 1'b0;
      idx_seen_r <= '0;
    end else begin
      idx_seen_r <= i_sample_idx;
      if (i_irq_set[IRQ_STALL]) begin
        stalled_r <= 1'b1;
      end else if (i_sample_idx != idx_seen_r) begin
        stalled_r <= 1'b0;
      end
    end
  end

  // HOST COMMAND
  assign cmd_word = merge_strobes('0, wr_data, wr_strb);
  assign cmd_op = cmd_op_e'(cmd_word[CMD_OP_LSB+:3]);
  assign cmd_ch = cmd_word[CH_W-1:0];
  // A CMD write without a valid opcode or channel completes with no command.
  assign cmd_issue = wr_go && wr_word_addr == ADDR_CMD && int'(cmd_ch) < NUM_CHANNELS &&
      cmd_op inside {CMD_ASSIGN, CMD_ARM, CMD_RATE, CMD_OFFSET, CMD_STOP};

  always_comb begin
    host_cmd_nxt = '0;
    host_cmd_nxt.op = cmd_op;
    host_cmd_nxt.ch = cmd_ch;

    host_cmd_nxt.cfg.src = code_src_e'(rw_r[RW_CODE_CTRL][0]);
    host_cmd_nxt.cfg.boc = rw_r[RW_CODE_CTRL][1];
    host_cmd_nxt.cfg.band = band_e'(rw_r[RW_CODE_CTRL][2]);
    host_cmd_nxt.cfg.sec_len_m1 = rw_r[RW_CODE_CTRL][16+:SEC_W];
    host_cmd_nxt.cfg.len_m1 = rw_r[RW_CODE_LEN][LEN_W-1:0];
    host_cmd_nxt.cfg.mem_base = rw_r[RW_CODE_LEN][16+:CODE_AW];
    host_cmd_nxt.cfg.lfsr1.taps = rw_r[RW_LFSR1_POLY][LFSR_W-1:0];
    host_cmd_nxt.cfg.lfsr1.init = rw_r[RW_LFSR1_POLY][16+:LFSR_W];
    host_cmd_nxt.cfg.lfsr1.stages_m1 = rw_r[RW_LFSR1_CTRL][LFSR_STG_W-1:0];
    host_cmd_nxt.cfg.lfsr1.reload_idx = rw_r[RW_LFSR1_CTRL][16+:CHIP_W];
    host_cmd_nxt.cfg.lfsr1.reload_en = rw_r[RW_LFSR1_CTRL][31];
    host_cmd_nxt.cfg.lfsr2.taps = rw_r[RW_LFSR2_POLY][LFSR_W-1:0];
    host_cmd_nxt.cfg.lfsr2.init = rw_r[RW_LFSR2_POLY][16+:LFSR_W];
    host_cmd_nxt.cfg.lfsr2.stages_m1 = rw_r[RW_LFSR2_CTRL][LFSR_STG_W-1:0];
    host_cmd_nxt.cfg.lfsr2.reload_idx = rw_r[RW_LFSR2_CTRL][16+:CHIP_W];
    host_cmd_nxt.cfg.lfsr2.reload_en = rw_r[RW_LFSR2_CTRL][31];
    host_cmd_nxt.cfg.half_narrow = rw_r[RW_SPACING][SPC_W-1:0];
    host_cmd_nxt.cfg.half_wide = rw_r[RW_SPACING][16+:SPC_W];
    for (int word_idx = 0; word_idx < SEC_LEN / 32; word_idx++) begin
      host_cmd_nxt.cfg.sec_code[word_idx*32+:32] = rw_r[RW_SEC_CODE0+word_idx];
    end

    host_cmd_nxt.arm.target = {
      rw_r[RW_ARM_TARGET_HI][15:0], rw_r[RW_ARM_TARGET_LO], rw_r[RW_ARM_TARGET_FRAC][15:0]
    };
    host_cmd_nxt.arm.period = {
      rw_r[RW_ARM_PERIOD_INT][PERIOD_INT_W-1:0], rw_r[RW_ARM_PERIOD_FRAC][TGT_FRAC_W-1:0]
    };
    host_cmd_nxt.arm.epoch = rw_r[RW_ARM_EPOCH][EPOCH_W-1:0];
    host_cmd_nxt.arm.sec_idx = rw_r[RW_ARM_EPOCH][16+:SEC_W];
    host_cmd_nxt.arm.carr_rate = rw_r[RW_ARM_CARR_RATE];
    host_cmd_nxt.arm.code_rate = rw_r[RW_ARM_CODE_RATE];
    host_cmd_nxt.arm.code_ofs = rw_r[RW_ARM_CODE_OFS];

    host_cmd_nxt.upd.epoch = rw_r[RW_UPD_EPOCH][EPOCH_W-1:0];
    host_cmd_nxt.upd.carr_rate = rw_r[RW_UPD_CARR_RATE];
    host_cmd_nxt.upd.code_rate = rw_r[RW_UPD_CODE_RATE];

    host_cmd_nxt.ofs.epoch = rw_r[RW_OFS_EPOCH][EPOCH_W-1:0];
    host_cmd_nxt.ofs.ofs_rate = rw_r[RW_OFS_RATE];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r <= 1'b0;
    end else if (cmd_issue) begin
      cmd_busy_r <= 1'b1;
    end else if (i_host_ready) begin
      cmd_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_issue) begin
      host_cmd_r <= host_cmd_nxt;
    end
  end

  assign o_host_valid = cmd_busy_r;
  assign o_host_cmd   = host_cmd_r;

  // CODE RAM WRITE
  assign code_issue   = wr_go && wr_word_addr == ADDR_CODE_DATA_HI;
  assign code_taken   = code_busy_r && i_code_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_busy_r <= 1'b0;
    end else if (code_issue) begin
      code_busy_r <= 1'b1;
    end else if (code_taken) begin
      code_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (code_issue) begin
      code_addr_r  <= code_addr_reg_r;
      code_wdata_r <= {cmd_word, rw_r[RW_CODE_DATA_LO]};
    end
  end

  assign o_code_we    = code_busy_r;
  assign o_code_addr  = code_addr_r;
  assign o_code_wdata = code_wdata_r;

  // WRITE RESPONSE
  // A CODE_DATA_HI write answers only once the code RAM has taken the word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
    end else if ((wr_go && !code_issue) || code_taken) begin
      bvalid_r <= 1'b1;
      bresp_r  <= (code_taken || wr_mapped) ? RESP_OKAY : RESP_SLVERR;
    end else if (i_s_bready) begin
      bvalid_r <= 1'b0;
    end
  end

  assign o_s_bvalid = bvalid_r;
  assign o_s_bresp = bresp_r;

  // READ CHANNEL
  assign o_s_arready = i_rst_n && !ar_pend_r && !ar_sample_r && !rvalid_r;
  assign ar_fire = i_s_arvalid && o_s_arready;
  assign rd_word_addr = ar_addr_r & WORD_ADDR_MASK;
  assign rd_mapped = addr_mapped(rd_word_addr);

  always_comb begin
    rd_value = '0;
    for (int reg_idx = 0; reg_idx < NUM_RW; reg_idx++) begin
      if (rd_word_addr == RW_ADDR[reg_idx]) begin
        rd_value = rw_r[reg_idx];
      end
    end
    case (rd_word_addr)
      ADDR_ID: rd_value = ID_VALUE;
      ADDR_VERSION: rd_value = VERSION_VALUE;
      ADDR_STATUS: begin
        rd_value[STATUS_TIME_LOST] = time_lost_r;
        rd_value[STATUS_STALLED]   = stalled_r;
      end
      ADDR_SAMPLE_INDEX_LO: rd_value = i_sample_idx[31:0];
      ADDR_SAMPLE_INDEX_HI: rd_value = {16'h0000, sample_hi_r};
      ADDR_GAP_COUNT: rd_value = i_gap_count;
      ADDR_GAP_SAMPLES: rd_value = i_gap_samples;
      ADDR_DUMP_LOST: rd_value = i_dump_lost;
      ADDR_IRQ_STATUS: rd_value = AXIL_DW'(irq_status_r);
      ADDR_DC_CTRL: rd_value = dc_ctrl_r;
      ADDR_BLANK_CTRL: rd_value = blank_ctrl_r;
      ADDR_AGC_CTRL: rd_value = AXIL_DW'(agc_log2_r);
      ADDR_AGC_SEQ: rd_value = i_agc_seq;
      ADDR_AGC_L1_BIN0: rd_value = i_agc.l1.bin_cnt[0];
      ADDR_AGC_L1_BIN1: rd_value = i_agc.l1.bin_cnt[1];
      ADDR_AGC_L1_BIN2: rd_value = i_agc.l1.bin_cnt[2];
      ADDR_AGC_L1_BIN3: rd_value = i_agc.l1.bin_cnt[3];
      ADDR_AGC_L1_SAT: rd_value = i_agc.l1.sat;
      ADDR_AGC_L1_BLANK: rd_value = i_agc.l1.blank;
      ADDR_AGC_L1_POWER: rd_value = i_agc.l1.power;
      ADDR_AGC_L5_BIN0: rd_value = i_agc.l5.bin_cnt[0];
      ADDR_AGC_L5_BIN1: rd_value = i_agc.l5.bin_cnt[1];
      ADDR_AGC_L5_BIN2: rd_value = i_agc.l5.bin_cnt[2];
      ADDR_AGC_L5_BIN3: rd_value = i_agc.l5.bin_cnt[3];
      ADDR_AGC_L5_SAT: rd_value = i_agc.l5.sat;
      ADDR_AGC_L5_BLANK: rd_value = i_agc.l5.blank;
      ADDR_AGC_L5_POWER: rd_value = i_agc.l5.power;
      ADDR_CMD_STATUS: rd_value[0] = cmd_busy_r;
      ADDR_CODE_ADDR: rd_value = AXIL_DW'(code_addr_reg_r);
      ADDR_DMA_STATUS: begin
        rd_value[0]   = i_dma_status.error;
        rd_value[1]   = i_dma_status.idle;
        rd_value[3:2] = i_dma_status.last_resp;
      end
      ADDR_RING_SIZE_LOG2: rd_value = AXIL_DW'(ring_log2_r);
      ADDR_WR_PTR: rd_value = i_dma_status.wr_ptr;
      ADDR_REC_DROP: rd_value = i_dma_status.rec_drop;
      default: ;
    endcase
    if (int'(rd_word_addr[AXIL_AW-1:2]) >= CH_STATE_WORD &&
        int'(rd_word_addr[AXIL_AW-1:2]) < CH_STATE_WORD + NUM_CHANNELS) begin
      rd_value = AXIL_DW'({
        i_ch_state[rd_word_addr[2+:CH_W]].run, i_ch_state[rd_word_addr[2+:CH_W]].tag
      });
    end
  end

  // The read samples state two cycles after acceptance, once a write accepted
  // in the same cycle has taken effect.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_pend_r <= 1'b0;
      ar_sample_r <= 1'b0;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
      sample_hi_r <= '0;
    end else begin
      ar_pend_r   <= ar_fire;
      ar_sample_r <= ar_pend_r;
      if (ar_sample_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= rd_mapped ? rd_value : '0;
        rresp_r  <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
        if (rd_word_addr == ADDR_SAMPLE_INDEX_LO) begin
          sample_hi_r <= i_sample_idx[IDX_W-1:32];
        end
      end else if (i_s_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      ar_addr_r <= i_s_araddr;
    end
  end

  assign o_s_rvalid = rvalid_r;
  assign o_s_rdata  = rdata_r;
  assign o_s_rresp  = rresp_r;

  // CONFIGURATION OUTPUTS
  always_comb begin
    o_fe_cfg = '0;
    o_fe_cfg.dc_en_l1 = dc_ctrl_r.en_l1;
    o_fe_cfg.dc_en_l5 = dc_ctrl_r.en_l5;
    o_fe_cfg.dc_k_l1 = dc_ctrl_r.k_l1;
    o_fe_cfg.dc_k_l5 = dc_ctrl_r.k_l5;
    o_fe_cfg.blank_en_l1 = blank_ctrl_r.en_l1;
    o_fe_cfg.blank_en_l5 = blank_ctrl_r.en_l5;
    o_fe_cfg.blank_r = blank_ctrl_r.run;
    o_fe_cfg.blank_h = blank_ctrl_r.hold;
    o_fe_cfg.agc_log2 = agc_log2_r;
    o_fe_cfg.stall_limit = rw_r[RW_STALL_LIMIT][15:0];

    o_dma_cfg = '0;
    o_dma_cfg.enable = rw_r[RW_DMA_CTRL][0];
    o_dma_cfg.event_en = rw_r[RW_DMA_CTRL][1];
    o_dma_cfg.base = {rw_r[RW_RING_BASE_HI][AXI_AW-33:0], rw_r[RW_RING_BASE_LO]};
    o_dma_cfg.size_log2 = ring_log2_r;
    o_dma_cfg.rd_ptr = rw_r[RW_RD_PTR];
    o_dma_cfg.corr_en = {rw_r[RW_CORR_EN_HI][NUM_CHANNELS-33:0], rw_r[RW_CORR_EN_LO]};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_hold(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_bvalid_hold :
  assert property (p_hold(o_s_bvalid, i_s_bready, o_s_bresp));
  a_rvalid_hold :
  assert property (p_hold(o_s_rvalid, i_s_rready, {o_s_rdata, o_s_rresp}));

  // Host side of the same rules
  a_awvalid_hold :
  assert property (p_hold(i_s_awvalid, o_s_awready, i_s_awaddr));
  a_wvalid_hold :
  assert property (p_hold(i_s_wvalid, o_s_wready, {i_s_wdata, i_s_wstrb}));
  a_arvalid_hold :
  assert property (p_hold(i_s_arvalid, o_s_arready, i_s_araddr));

  // A response follows only a write with both address and data taken.
  a_bvalid_after_aw_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_s_bvalid
  ) |-> $past(
      wr_go || code_taken
  ));
  a_one_write_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (aw_full_r || w_full_r) |-> !bvalid_r);
  a_rvalid_after_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_s_rvalid
  ) |-> $past(
      ar_sample_r
  ));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_awready && !o_s_wready && !o_s_arready);
  a_valid_low_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_bvalid && !o_s_rvalid);

  a_host_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_valid && !i_host_ready |=> o_host_valid && $stable(
      o_host_cmd
  ));
  a_code_we_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_code_we && !i_code_wready |=> o_code_we && $stable(
      {o_code_addr, o_code_wdata}
  ));
  a_no_cmd_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_issue |-> !cmd_busy_r);
  a_no_code_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_issue |-> !code_busy_r);
`endif

endmodule
