// ============================================================================
// vl_cap_rec.v : capture recording, memories and window reads
// ============================================================================
module vl_cap_rec #(
    parameter integer CAP_DEPTH = 4096
) (
    input wire clk,
    input wire rst_n,

    // actuator input slot
    input wire        act_u_valid,
    input wire [15:0] act_u_i,
    input wire [15:0] act_u_q,
    input wire        reg_dpd_bypass,

    // observation ADC
    input wire        adc_valid,
    input wire [13:0] adc_i,
    input wire [13:0] adc_q,

    // configuration
    input wire [31:0] reg_cap_cfg,

    // capture unit phases, the correlator's from recording on
    input wire rec_start,
    input wire rec_idle,
    input wire rec_record,
    input wire rec_corr,
    input wire rec_farrow,
    input wire rec_busy,

    // recording
    output wire       rec_u_write,
    output wire       rec_f_write,
    output wire       rec_corr_start,
    output wire       rec_last,
    output wire       rec_end,
    output reg  [3:0] rec_reason,

    // pass ports, read data one cycle later
    input  wire        corr_u_rd_en,
    input  wire [13:0] corr_u_rd_addr,
    input  wire        corr_f_rd_en,
    input  wire [13:0] corr_f_rd_addr,
    input  wire        farrow_u_rd_en,
    input  wire [13:0] farrow_u_rd_addr,
    input  wire        farrow_f_rd_en,
    input  wire [13:0] farrow_f_rd_addr,
    input  wire        farrow_y_wr_en,
    input  wire [13:0] farrow_y_wr_addr,
    input  wire [31:0] farrow_y_wr_data,
    output wire [31:0] rec_u_data,
    output wire [27:0] rec_f_data,
    output wire [31:0] rec_y_data,

    // engine read port
    input wire        nwt_cap_rd_en,
    input wire [13:0] nwt_cap_rd_addr,

    // register window read
    input  wire        reg_cap_rd_en,
    input  wire [ 1:0] reg_cap_rd_mem,
    input  wire [15:0] reg_cap_rd_index,
    output reg         cap_rd_valid,
    output reg  [31:0] cap_rd_data
);

  `include "vl_defs.vh"

  // ===========================================================================
  // Sizes, fields and codes
  // ===========================================================================
  localparam integer CAP_AW = VL_CAP_AW;
  localparam integer CAP_U_WORDS = CAP_DEPTH + VL_CAP_HIST;
  localparam integer CAP_F_WORDS = CAP_DEPTH + VL_CAP_RAW_XTRA;
  localparam integer CAP_U_AW = $clog2(CAP_U_WORDS);
  localparam integer CAP_F_AW = $clog2(CAP_F_WORDS);
  localparam integer CAP_U_LAST_INT = CAP_U_WORDS - 1;
  localparam integer CAP_F_LAST_INT = CAP_F_WORDS - 1;
  localparam integer CAP_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer CAP_RAW_W = 2 * VL_ADC_W;
  localparam integer CAP_INDEX_W = 16;

  localparam [CAP_AW-1:0] CAP_U_LAST = CAP_U_LAST_INT[CAP_AW-1:0];
  localparam [CAP_AW-1:0] CAP_F_LAST = CAP_F_LAST_INT[CAP_AW-1:0];
  localparam [CAP_INDEX_W-1:0] CAP_U_LIMIT = CAP_U_WORDS[CAP_INDEX_W-1:0];
  localparam [CAP_INDEX_W-1:0] CAP_F_LIMIT = CAP_F_WORDS[CAP_INDEX_W-1:0];

  // f[0] is the ADC sample 81 + PLANT_DELAY - 40 cycles after u[0]
  localparam integer CAP_DELAY_FIELD_W = 10;
  localparam integer CAP_WAIT_W = CAP_DELAY_FIELD_W + 1;
  localparam integer CAP_F_OFFSET_INT = VL_ACT_TO_DAC - VL_CAP_RAW_PRE;
  localparam [CAP_WAIT_W-1:0] CAP_F_OFFSET = CAP_F_OFFSET_INT[CAP_WAIT_W-1:0];
  localparam [CAP_WAIT_W-1:0] CAP_WAIT_ONE = {{(CAP_WAIT_W - 1) {1'b0}}, 1'b1};

  localparam integer CAP_CLIP_LSB = 16;
  localparam integer CAP_LIMIT_W = 16;

  localparam [VL_ADC_W-1:0] CAP_ADC_MAX = {1'b0, {(VL_ADC_W - 1) {1'b1}}};
  localparam [VL_ADC_W-1:0] CAP_ADC_MIN = {1'b1, {(VL_ADC_W - 1) {1'b0}}};

  localparam [VL_REASON_W-1:0] CAP_OK = 4'd0;
  localparam [VL_REASON_W-1:0] CAP_REJ_CLIP = 4'd1;
  localparam [VL_REASON_W-1:0] CAP_REJ_GAP = 4'd2;
  localparam [VL_REASON_W-1:0] CAP_REJ_UFLOW = 4'd3;
  localparam [VL_REASON_W-1:0] CAP_REJ_BYPASS = 4'd4;

  // The correlator's first pass reads f from f[16] on at one word a cycle,
  // as fast as the writer, and its later passes and u reads trail further.
  // It starts two cycles after f[288] is written, so the writer of each
  // memory leads every read by more than one 256-word macro row, and the
  // two never address one row in the same cycle.
  localparam integer CAP_ROW_WORDS = 256;
  localparam integer CAP_CORR_F_FIRST = 2 * VL_CAP_HIST;
  localparam integer CAP_CORR_MARGIN = 16;
  localparam integer CAP_CORR_LEAD_INT = CAP_ROW_WORDS + CAP_CORR_F_FIRST + CAP_CORR_MARGIN;
  localparam [CAP_AW-1:0] CAP_CORR_LEAD = CAP_CORR_LEAD_INT[CAP_AW-1:0];

  localparam [1:0] CAP_MEM_U = 2'd0;
  localparam [1:0] CAP_MEM_F = 2'd1;
  localparam [1:0] CAP_MEM_Y = 2'd2;

  // ===========================================================================
  // Input register
  // ===========================================================================
  reg                  cap_u_valid_s1;
  reg                  cap_bypass_s1;
  reg                  cap_adc_valid_s1;
  reg                  cap_adc_clip_s1;
  reg  [ CAP_IQ_W-1:0] cap_u_s1;
  reg  [CAP_RAW_W-1:0] cap_adc_s1;

  wire                 cap_adc_clipped;

  assign cap_adc_clipped = (adc_i == CAP_ADC_MAX) || (adc_i == CAP_ADC_MIN) ||
      (adc_q == CAP_ADC_MAX) || (adc_q == CAP_ADC_MIN);

  // The clip flag is taken from the ports, so that the clip counter does not
  // load the sample register, which drives every feedback macro.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_u_valid_s1   <= 1'b0;
      cap_bypass_s1    <= 1'b0;
      cap_adc_valid_s1 <= 1'b0;
      cap_adc_clip_s1  <= 1'b0;
    end else begin
      cap_u_valid_s1   <= act_u_valid;
      cap_bypass_s1    <= reg_dpd_bypass;
      cap_adc_valid_s1 <= adc_valid;
      cap_adc_clip_s1  <= cap_adc_clipped;
    end
  end

  always @(posedge clk) begin
    cap_u_s1   <= {act_u_q, act_u_i};
    cap_adc_s1 <= {adc_q, adc_i};
  end

  // ===========================================================================
  // Write enables
  // ===========================================================================
  // Each memory's write enable is a register that drives the macros alone,
  // and the counters read a copy of it. One gate driving the 17 feedback
  // macros and the clip counter missed the clock. The copies are kept
  // because synthesis would otherwise join them.
  (* keep *)reg                   cap_u_write;
  (* keep *)reg                   cap_u_write_dup;
  (* keep *)reg                   cap_f_write;
  (* keep *)reg                   cap_f_write_dup;
  reg                   cap_u_write_next;
  reg                   cap_f_write_next;

  reg  [    CAP_AW-1:0] cap_u_cnt;
  reg  [CAP_WAIT_W-1:0] cap_f_wait;
  reg  [    CAP_AW-1:0] cap_f_cnt;

  wire [CAP_WAIT_W-1:0] cap_f_wait_start;

  assign cap_f_wait_start = CAP_F_OFFSET + {1'b0, reg_cap_cfg[CAP_DELAY_FIELD_W-1:0]};

  // The record phase begins after rec_start and ends after rec_last, and
  // nothing else moves the capture state in or out of it.
  always @(*) begin
    cap_u_write_next = 1'b0;
    cap_f_write_next = 1'b0;
    if (rec_start) begin
      cap_u_write_next = 1'b1;
      cap_f_write_next = (cap_f_wait_start == {CAP_WAIT_W{1'b0}});
    end else if (rec_record && !rec_last) begin
      cap_u_write_next = cap_u_write_dup && (cap_u_cnt != CAP_U_LAST);
      cap_f_write_next = cap_f_write_dup || (cap_f_wait == CAP_WAIT_ONE);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_u_write     <= 1'b0;
      cap_u_write_dup <= 1'b0;
      cap_f_write     <= 1'b0;
      cap_f_write_dup <= 1'b0;
    end else begin
      cap_u_write     <= cap_u_write_next;
      cap_u_write_dup <= cap_u_write_next;
      cap_f_write     <= cap_f_write_next;
      cap_f_write_dup <= cap_f_write_next;
    end
  end

  // ===========================================================================
  // Recording
  // ===========================================================================
  reg  [                   CAP_LIMIT_W-1:0] cap_clip_limit;
  reg  [                        CAP_AW-1:0] cap_clip_cnt;
  reg                                       cap_seen_gap;
  reg                                       cap_seen_uflow;
  reg                                       cap_seen_bypass;

  // CAP_CFG bits between PLANT_DELAY and CLIP_LIMIT are not used
  wire [CAP_CLIP_LSB-CAP_DELAY_FIELD_W-1:0] cap_cfg_spare_unused;

  assign cap_cfg_spare_unused = reg_cap_cfg[CAP_CLIP_LSB-1:CAP_DELAY_FIELD_W];

  assign rec_u_write = cap_u_write;
  assign rec_f_write = cap_f_write;
  assign rec_corr_start = cap_f_write_dup && (cap_f_cnt == CAP_CORR_LEAD);
  assign rec_last = cap_f_write_dup && (cap_f_cnt == CAP_F_LAST);

  // The end of recording is flagged as the last ADC sample enters the input
  // register, one cycle ahead of its write.
  assign rec_end = cap_f_write_dup && (cap_f_cnt == CAP_F_LAST - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_clip_limit  <= {CAP_LIMIT_W{1'b0}};
      cap_u_cnt       <= {CAP_AW{1'b0}};
      cap_f_wait      <= {CAP_WAIT_W{1'b0}};
      cap_f_cnt       <= {CAP_AW{1'b0}};
      cap_clip_cnt    <= {CAP_AW{1'b0}};
      cap_seen_gap    <= 1'b0;
      cap_seen_uflow  <= 1'b0;
      cap_seen_bypass <= 1'b0;
    end else if (rec_start) begin
      cap_clip_limit  <= reg_cap_cfg[CAP_CLIP_LSB+:CAP_LIMIT_W];
      cap_u_cnt       <= {CAP_AW{1'b0}};
      cap_f_wait      <= cap_f_wait_start;
      cap_f_cnt       <= {CAP_AW{1'b0}};
      cap_clip_cnt    <= {CAP_AW{1'b0}};
      cap_seen_gap    <= 1'b0;
      cap_seen_uflow  <= 1'b0;
      cap_seen_bypass <= 1'b0;
    end else begin
      if (cap_u_write_dup) begin
        cap_u_cnt <= cap_u_cnt + 1'b1;
        if (!cap_u_valid_s1) cap_seen_uflow <= 1'b1;
        if (cap_bypass_s1) cap_seen_bypass <= 1'b1;
      end
      if (cap_f_write_dup) begin
        cap_f_cnt <= cap_f_cnt + 1'b1;
        if (!cap_adc_valid_s1) cap_seen_gap <= 1'b1;
        if (cap_adc_valid_s1 && cap_adc_clip_s1) cap_clip_cnt <= cap_clip_cnt + 1'b1;
      end else if (rec_record) begin
        cap_f_wait <= cap_f_wait - 1'b1;
      end
    end
  end

  // capture end, lowest reason first
  always @(*) begin
    if ({{(CAP_LIMIT_W - CAP_AW) {1'b0}}, cap_clip_cnt} > cap_clip_limit) begin
      rec_reason = CAP_REJ_CLIP;
    end else if (cap_seen_gap) begin
      rec_reason = CAP_REJ_GAP;
    end else if (cap_seen_uflow) begin
      rec_reason = CAP_REJ_UFLOW;
    end else if (cap_seen_bypass) begin
      rec_reason = CAP_REJ_BYPASS;
    end else begin
      rec_reason = CAP_OK;
    end
  end

  // ===========================================================================
  // Memory ports
  // ===========================================================================
  // The recorder writes u and f on a port of its own. Their read port serves
  // the correlator from its start in recording on, then one pass at a time.
  // The engine and the register window reach the memories only while the
  // unit is idle, the engine first. A window read that loses answers zero,
  // because the register block refuses CAP_DATA reads while the engine is
  // busy.
  reg                  cap_u_rd_en;
  reg  [   CAP_AW-1:0] cap_u_rd_addr;
  reg                  cap_f_rd_en;
  reg  [   CAP_AW-1:0] cap_f_rd_addr;
  reg                  cap_y_en;
  reg                  cap_y_we;
  reg  [   CAP_AW-1:0] cap_y_addr;

  wire                 cap_eng_rd;
  wire                 cap_win_rd;
  wire                 cap_win_u;
  wire                 cap_win_f;
  wire                 cap_win_y;
  wire [   CAP_AW-1:0] cap_win_addr;

  wire [ CAP_IQ_W-1:0] cap_u_rdata;
  wire [CAP_RAW_W-1:0] cap_f_rdata;
  wire [ CAP_IQ_W-1:0] cap_y_rdata;

  assign cap_eng_rd = nwt_cap_rd_en && !rec_busy;
  assign cap_win_rd = reg_cap_rd_en && !rec_busy && !nwt_cap_rd_en;
  assign cap_win_u = cap_win_rd && (reg_cap_rd_mem == CAP_MEM_U) &&
      (reg_cap_rd_index < CAP_U_LIMIT);
  assign cap_win_f = cap_win_rd && (reg_cap_rd_mem == CAP_MEM_F) &&
      (reg_cap_rd_index < CAP_F_LIMIT);
  assign cap_win_y = cap_win_rd && (reg_cap_rd_mem == CAP_MEM_Y) &&
      (reg_cap_rd_index < CAP_U_LIMIT);
  assign cap_win_addr = reg_cap_rd_index[CAP_AW-1:0];

  always @(*) begin
    cap_u_rd_en   = 1'b0;
    cap_u_rd_addr = corr_u_rd_addr;
    if (rec_idle) begin
      cap_u_rd_en   = cap_eng_rd || cap_win_u;
      cap_u_rd_addr = cap_eng_rd ? nwt_cap_rd_addr : cap_win_addr;
    end else if (rec_corr) begin
      cap_u_rd_en = corr_u_rd_en;
    end else if (rec_farrow) begin
      cap_u_rd_en   = farrow_u_rd_en;
      cap_u_rd_addr = farrow_u_rd_addr;
    end
  end

  always @(*) begin
    cap_f_rd_en   = 1'b0;
    cap_f_rd_addr = corr_f_rd_addr;
    if (rec_idle) begin
      cap_f_rd_en   = cap_win_f;
      cap_f_rd_addr = cap_win_addr;
    end else if (rec_corr) begin
      cap_f_rd_en = corr_f_rd_en;
    end else if (rec_farrow) begin
      cap_f_rd_en   = farrow_f_rd_en;
      cap_f_rd_addr = farrow_f_rd_addr;
    end
  end

  always @(*) begin
    cap_y_en   = 1'b0;
    cap_y_we   = 1'b0;
    cap_y_addr = farrow_y_wr_addr;
    if (rec_idle) begin
      cap_y_en   = cap_eng_rd || cap_win_y;
      cap_y_addr = cap_eng_rd ? nwt_cap_rd_addr : cap_win_addr;
    end else if (rec_farrow) begin
      cap_y_en = farrow_y_wr_en;
      cap_y_we = farrow_y_wr_en;
    end
  end

  vl_ram_rows #(
      .DEPTH (CAP_U_WORDS),
      .WIDTH (CAP_IQ_W),
      .ADDR_W(CAP_U_AW)
  ) u_u_ram (
      .clk    (clk),
      .wr_en  (cap_u_write),
      .wr_addr(cap_u_cnt[CAP_U_AW-1:0]),
      .wr_data(cap_u_s1),
      .rd_en  (cap_u_rd_en),
      .rd_addr(cap_u_rd_addr[CAP_U_AW-1:0]),
      .rd_data(cap_u_rdata)
  );

  vl_ram_rows #(
      .DEPTH (CAP_F_WORDS),
      .WIDTH (CAP_RAW_W),
      .ADDR_W(CAP_F_AW)
  ) u_f_ram (
      .clk    (clk),
      .wr_en  (cap_f_write),
      .wr_addr(cap_f_cnt[CAP_F_AW-1:0]),
      .wr_data(cap_adc_s1),
      .rd_en  (cap_f_rd_en),
      .rd_addr(cap_f_rd_addr[CAP_F_AW-1:0]),
      .rd_data(cap_f_rdata)
  );

  vl_ram_sp #(
      .DEPTH (CAP_U_WORDS),
      .WIDTH (CAP_IQ_W),
      .ADDR_W(CAP_U_AW)
  ) u_y_ram (
      .clk  (clk),
      .en   (cap_y_en),
      .we   (cap_y_we),
      .addr (cap_y_addr[CAP_U_AW-1:0]),
      .wdata(farrow_y_wr_data),
      .rdata(cap_y_rdata)
  );

  // Address bits above a memory's depth stay unconnected below 8,192 samples
  wire [3*CAP_AW-1:0] cap_addr_unused;

  assign cap_addr_unused = {cap_u_rd_addr, cap_f_rd_addr, cap_y_addr};

  assign rec_u_data      = cap_u_rdata;
  assign rec_f_data      = cap_f_rdata;
  assign rec_y_data      = cap_y_rdata;

  // ===========================================================================
  // Register window answer, two cycles after the request
  // ===========================================================================
  reg cap_win_pend_s1;
  reg cap_win_u_s1;
  reg cap_win_f_s1;
  reg cap_win_y_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_win_pend_s1 <= 1'b0;
      cap_win_u_s1    <= 1'b0;
      cap_win_f_s1    <= 1'b0;
      cap_win_y_s1    <= 1'b0;
      cap_rd_valid    <= 1'b0;
      cap_rd_data     <= {CAP_IQ_W{1'b0}};
    end else begin
      cap_win_pend_s1 <= reg_cap_rd_en;
      cap_win_u_s1    <= cap_win_u;
      cap_win_f_s1    <= cap_win_f;
      cap_win_y_s1    <= cap_win_y;
      cap_rd_valid    <= cap_win_pend_s1;
      if (cap_win_u_s1) begin
        cap_rd_data <= cap_u_rdata;
      end else if (cap_win_f_s1) begin
        cap_rd_data <= {
          {(VL_SAMPLE_W - VL_ADC_W) {cap_f_rdata[CAP_RAW_W-1]}},
          cap_f_rdata[CAP_RAW_W-1:VL_ADC_W],
          {(VL_SAMPLE_W - VL_ADC_W) {cap_f_rdata[VL_ADC_W-1]}},
          cap_f_rdata[VL_ADC_W-1:0]
        };
      end else if (cap_win_y_s1) begin
        cap_rd_data <= cap_y_rdata;
      end else begin
        cap_rd_data <= {CAP_IQ_W{1'b0}};
      end
    end
  end

endmodule
