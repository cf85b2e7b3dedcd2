`include "icu_defs.vh"

module icu_regs #(
    parameter LANES = 4,
    parameter SAMPLES_PER_CLOCK = 2,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16
) (
    input wire clk,
    input wire rst_n,

    // apb slave
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [`ICU_APB_ADDR_BITS-1:0] s_apb_paddr,
    input  wire [                  31:0] s_apb_pwdata,
    input  wire [                   3:0] s_apb_pstrb,
    input  wire [                   2:0] s_apb_pprot,
    output wire [                  31:0] s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr,

    // control
    output wire       ctrl_enable,
    output wire       enable_rise,
    output wire       abort_request,
    output wire       halted,
    input  wire       halt_set,
    input  wire [3:0] halt_code,
    input  wire       enable_clear,
    input  wire       busy,
    input  wire       aborting,

    // descriptor ring
    output wire [31:0] dq_base,
    output wire [15:0] dq_size,
    output wire [15:0] dq_tail,
    output wire        dq_size_write,
    input  wire [15:0] dq_head,

    // completion ring
    output wire [31:0] cq_base,
    output wire [15:0] cq_size,
    output wire [15:0] cq_tail,
    output wire        cq_size_write,
    input  wire [15:0] cq_head,

    // output ring
    output wire [31:0] out_base,
    output wire [31:0] out_size,
    output wire [31:0] out_rptr,
    output wire        out_size_write,
    input  wire [31:0] out_wptr,

    // events
    input wire [`ICU_INT_BITS-1:0] int_set,
    input wire [              3:0] event_ecc_corr,
    input wire [              3:0] event_ecc_uncorr,
    input wire [              2:0] event_read_error,
    input wire [              2:0] event_write_error,
    input wire                     event_lossless,
    input wire                     event_done,
    input wire                     event_failed,

    output wire irq
);

  localparam COUNTERS = 7;
  localparam CNT_ECC_CORR = 0;
  localparam CNT_ECC_UNCORR = 1;
  localparam CNT_RD_ERR = 2;
  localparam CNT_WR_ERR = 3;
  localparam CNT_LOSSLESS = 4;
  localparam CNT_DONE = 5;
  localparam CNT_FAILED = 6;

  localparam [31:0] BUILD_VALUE = (LANES & 32'hF) | ((SAMPLES_PER_CLOCK & 32'hF) << 4) |
      ((SAMPLE_BITS & 32'h1F) << 8) | ((MAX_COLUMNS & 32'hFFF) << 16);

  // apb phases
  // the map is word addressed, so paddr[1:0] are ignored
  wire [`ICU_APB_ADDR_BITS-1:0] word_addr = {s_apb_paddr[`ICU_APB_ADDR_BITS-1:2], 2'b00};
  wire setup_phase = s_apb_psel && !s_apb_penable;
  wire access_write = s_apb_psel && s_apb_penable && s_apb_pwrite;

  // register state
  reg enable_reg;
  reg halted_reg;
  reg [3:0] halt_code_reg;
  reg [`ICU_INT_BITS-1:0] int_status_reg;
  reg [`ICU_INT_BITS-1:0] int_enable_reg;
  reg [31:0] dq_base_reg;
  reg [15:0] dq_size_reg;
  reg [15:0] dq_tail_reg;
  reg [31:0] cq_base_reg;
  reg [15:0] cq_size_reg;
  reg [15:0] cq_tail_reg;
  reg [31:0] out_base_reg;
  reg [31:0] out_size_reg;
  reg [31:0] out_rptr_reg;
  reg [31:0] counter_reg[0:COUNTERS-1];
  reg [31:0] prdata_reg;
  reg pslverr_reg;

  // address decode
  reg mapped;
  reg [31:0] read_value;

  always @(*) begin
    mapped = 1'b1;
    read_value = 32'd0;
    case (word_addr)
      `ICU_REG_ID: read_value = `ICU_ID_VALUE;
      `ICU_REG_VERSION: read_value = `ICU_VERSION_VALUE;
      `ICU_REG_BUILD: read_value = BUILD_VALUE;
      `ICU_REG_CTRL: read_value = {31'd0, enable_reg};
      `ICU_REG_STATUS: read_value = {20'd0, halt_code_reg, 5'd0, aborting, halted_reg, busy};
      `ICU_REG_INT_STATUS: read_value = {{(32 - `ICU_INT_BITS) {1'b0}}, int_status_reg};
      `ICU_REG_INT_ENABLE: read_value = {{(32 - `ICU_INT_BITS) {1'b0}}, int_enable_reg};
      `ICU_REG_DQ_BASE: read_value = dq_base_reg;
      `ICU_REG_DQ_SIZE: read_value = {16'd0, dq_size_reg};
      `ICU_REG_DQ_HEAD: read_value = {16'd0, dq_head};
      `ICU_REG_DQ_TAIL: read_value = {16'd0, dq_tail_reg};
      `ICU_REG_CQ_BASE: read_value = cq_base_reg;
      `ICU_REG_CQ_SIZE: read_value = {16'd0, cq_size_reg};
      `ICU_REG_CQ_HEAD: read_value = {16'd0, cq_head};
      `ICU_REG_CQ_TAIL: read_value = {16'd0, cq_tail_reg};
      `ICU_REG_OUT_BASE: read_value = out_base_reg;
      `ICU_REG_OUT_SIZE: read_value = out_size_reg;
      `ICU_REG_OUT_WPTR: read_value = out_wptr;
      `ICU_REG_OUT_RPTR: read_value = out_rptr_reg;
      `ICU_REG_CNT_ECC_CORR: read_value = counter_reg[CNT_ECC_CORR];
      `ICU_REG_CNT_ECC_UNCORR: read_value = counter_reg[CNT_ECC_UNCORR];
      `ICU_REG_CNT_RD_ERR: read_value = counter_reg[CNT_RD_ERR];
      `ICU_REG_CNT_WR_ERR: read_value = counter_reg[CNT_WR_ERR];
      `ICU_REG_CNT_LOSSLESS: read_value = counter_reg[CNT_LOSSLESS];
      `ICU_REG_CNT_DONE: read_value = counter_reg[CNT_DONE];
      `ICU_REG_CNT_FAILED: read_value = counter_reg[CNT_FAILED];
      default: mapped = 1'b0;
    endcase
  end

  // write strobes
  wire write_ctrl = access_write && (word_addr == `ICU_REG_CTRL);
  wire write_int_status = access_write && (word_addr == `ICU_REG_INT_STATUS);
  wire write_int_enable = access_write && (word_addr == `ICU_REG_INT_ENABLE);
  wire write_ring_config = access_write && !enable_reg;
  wire write_dq_base = write_ring_config && (word_addr == `ICU_REG_DQ_BASE);
  wire write_dq_size = write_ring_config && (word_addr == `ICU_REG_DQ_SIZE);
  wire write_dq_tail = access_write && (word_addr == `ICU_REG_DQ_TAIL);
  wire write_cq_base = write_ring_config && (word_addr == `ICU_REG_CQ_BASE);
  wire write_cq_size = write_ring_config && (word_addr == `ICU_REG_CQ_SIZE);
  wire write_cq_tail = access_write && (word_addr == `ICU_REG_CQ_TAIL);
  wire write_out_base = write_ring_config && (word_addr == `ICU_REG_OUT_BASE);
  wire write_out_size = write_ring_config && (word_addr == `ICU_REG_OUT_SIZE);
  wire write_out_rptr = access_write && (word_addr == `ICU_REG_OUT_RPTR);

  wire write_abort = write_ctrl && s_apb_pwdata[`ICU_CTRL_ABORT];
  wire write_enable = write_ctrl && !s_apb_pwdata[`ICU_CTRL_ABORT];
  wire enable_set = write_enable && s_apb_pwdata[`ICU_CTRL_ENABLE] && !enable_reg;

  // ctrl and status
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
      halted_reg <= 1'b0;
      halt_code_reg <= `ICU_HALT_NONE;
    end else begin
      // a hardware clear in the same cycle as a software enable wins
      if (enable_clear) enable_reg <= 1'b0;
      else if (write_enable) enable_reg <= s_apb_pwdata[`ICU_CTRL_ENABLE];

      if (halt_set) begin
        halted_reg <= 1'b1;
        halt_code_reg <= halt_code;
      end else if (enable_set && !enable_clear) begin
        halted_reg <= 1'b0;
        halt_code_reg <= `ICU_HALT_NONE;
      end
    end
  end

  // interrupts
  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {`ICU_INT_BITS{1'b0}};
      int_enable_reg <= {`ICU_INT_BITS{1'b0}};
    end else begin
      int_status_reg <= (int_status_reg &
          ~(write_int_status ? s_apb_pwdata[`ICU_INT_BITS-1:0] : {`ICU_INT_BITS{1'b0}})) | int_set;
      if (write_int_enable) int_enable_reg <= s_apb_pwdata[`ICU_INT_BITS-1:0];
    end
  end

  // rings
  always @(posedge clk) begin
    if (!rst_n) begin
      dq_base_reg  <= 32'd0;
      dq_size_reg  <= 16'd0;
      dq_tail_reg  <= 16'd0;
      cq_base_reg  <= 32'd0;
      cq_size_reg  <= 16'd0;
      cq_tail_reg  <= 16'd0;
      out_base_reg <= 32'd0;
      out_size_reg <= 32'd0;
      out_rptr_reg <= 32'd0;
    end else begin
      if (write_dq_base) dq_base_reg <= {s_apb_pwdata[31:4], 4'd0};
      if (write_dq_size) dq_size_reg <= s_apb_pwdata[15:0];
      if (write_cq_base) cq_base_reg <= {s_apb_pwdata[31:4], 4'd0};
      if (write_cq_size) cq_size_reg <= s_apb_pwdata[15:0];
      if (write_out_base) out_base_reg <= {s_apb_pwdata[31:4], 4'd0};
      if (write_out_size) out_size_reg <= {s_apb_pwdata[31:4], 4'd0};

      if (write_dq_tail && (s_apb_pwdata[31:16] == 16'd0) && (s_apb_pwdata[15:0] < dq_size_reg))
        dq_tail_reg <= s_apb_pwdata[15:0];
      if (write_cq_tail) cq_tail_reg <= s_apb_pwdata[15:0];
      if (write_out_rptr) out_rptr_reg <= {s_apb_pwdata[31:4], 4'd0};
    end
  end

  // counters
  reg [31:0] counter_increment[0:COUNTERS-1];

  always @(*) begin
    counter_increment[CNT_ECC_CORR] = {28'd0, event_ecc_corr};
    counter_increment[CNT_ECC_UNCORR] = {28'd0, event_ecc_uncorr};
    counter_increment[CNT_RD_ERR] = {29'd0, event_read_error};
    counter_increment[CNT_WR_ERR] = {29'd0, event_write_error};
    counter_increment[CNT_LOSSLESS] = {31'd0, event_lossless};
    counter_increment[CNT_DONE] = {31'd0, event_done};
    counter_increment[CNT_FAILED] = {31'd0, event_failed};
  end

  genvar counter_index;
  generate
    for (
        counter_index = 0; counter_index < COUNTERS; counter_index = counter_index + 1
    ) begin : g_counter
      localparam [`ICU_APB_ADDR_BITS-1:0] OFFSET = `ICU_REG_CNT_ECC_CORR + 4 * counter_index;
      wire clear = access_write && (word_addr == OFFSET);
      wire [32:0] sum = {1'b0, counter_reg[counter_index]} + {1'b0, counter_increment[counter_index]};

      always @(posedge clk) begin
        if (!rst_n) counter_reg[counter_index] <= 32'd0;
        else if (clear) counter_reg[counter_index] <= counter_increment[counter_index];
        else if (sum[32]) counter_reg[counter_index] <= 32'hFFFF_FFFF;
        else counter_reg[counter_index] <= sum[31:0];
      end
    end
  endgenerate

  // read data is captured in the setup phase and held through the access phase
  always @(posedge clk) begin
    if (!rst_n) begin
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end else if (setup_phase) begin
      prdata_reg  <= (mapped && !s_apb_pwrite) ? read_value : 32'd0;
      pslverr_reg <= !mapped;
    end
  end

  assign s_apb_prdata = prdata_reg;
  assign s_apb_pslverr = pslverr_reg && s_apb_psel && s_apb_penable;
  assign s_apb_pready = rst_n;

  assign ctrl_enable = enable_reg;
  assign enable_rise = enable_set && !enable_clear && !halt_set;
  assign abort_request = write_abort;
  assign halted = halted_reg;
  assign dq_base = dq_base_reg;
  assign dq_size = dq_size_reg;
  assign dq_tail = dq_tail_reg;
  assign dq_size_write = write_dq_size;
  assign cq_base = cq_base_reg;
  assign cq_size = cq_size_reg;
  assign cq_tail = cq_tail_reg;
  assign cq_size_write = write_cq_size;
  assign out_base = out_base_reg;
  assign out_size = out_size_reg;
  assign out_rptr = out_rptr_reg;
  assign out_size_write = write_out_size;
  assign irq = |(int_status_reg & int_enable_reg);

  // unused apb inputs
  wire unused_apb = &{1'b0, s_apb_pstrb, s_apb_pprot, s_apb_paddr[1:0]};

endmodule
