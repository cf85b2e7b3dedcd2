`include "icu_defs.vh"

module icu_regs_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_apb_psel,
    input logic                     s_apb_penable,
    input logic                     s_apb_pwrite,
    input logic [             11:0] s_apb_paddr,
    input logic [             31:0] s_apb_pwdata,
    input logic                     s_apb_pready,
    input logic                     s_apb_pslverr,
    input logic [`ICU_INT_BITS-1:0] int_set,
    input logic [`ICU_INT_BITS-1:0] int_status_reg,
    input logic [`ICU_INT_BITS-1:0] int_enable_reg,
    input logic                     halt_set,
    input logic                     halted_reg,
    input logic [              3:0] halt_code_reg,
    input logic                     busy,
    input logic                     aborting,
    input logic                     setup_phase,
    input logic [             11:0] word_addr,
    input logic [             31:0] prdata_reg,
    input logic                     enable_reg,
    input logic                     enable_clear,
    input logic                     irq,
    input logic [              3:0] event_ecc_corr,
    input logic [              3:0] event_ecc_uncorr,
    input logic [              2:0] event_read_error,
    input logic [              2:0] event_write_error,
    input logic                     event_lossless,
    input logic                     event_done,
    input logic                     event_failed,
    input logic [            223:0] counters
);

  // apb slave
  always_comb begin
    if (!rst_n) assert (!s_apb_pready);
  end

  property pslverr_in_access;
    @(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_psel && s_apb_penable;
  endproperty
  assert property (pslverr_in_access);

  property apb_setup_before_access;
    @(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable;
  endproperty
  assume property (apb_setup_before_access);

  property apb_stable_in_access;
    @(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> $stable(
        s_apb_paddr
    ) && $stable(
        s_apb_pwrite
    ) && $stable(
        s_apb_pwdata
    );
  endproperty
  assume property (apb_stable_in_access);

  // STATUS: a read returns BUSY of its setup phase, and ABORTING clears as HALTED is set with code 3, or
  // code 2 when a record write failed during the abort
  property status_read_returns_busy;
    @(posedge clk) disable iff (!rst_n)
        setup_phase && !s_apb_pwrite && word_addr == `ICU_REG_STATUS |=> prdata_reg[0] == $past(busy);
  endproperty
  assert property (status_read_returns_busy);

  property aborting_clears_with_halt;
    @(posedge clk) disable iff (!rst_n)
        $fell(aborting) && $past(rst_n) |-> halted_reg &&
        (halt_code_reg == `ICU_HALT_ABORTED || halt_code_reg == `ICU_HALT_RECORD_ERROR);
  endproperty
  assert property (aborting_clears_with_halt);

  property aborting_is_busy;
    @(posedge clk) disable iff (!rst_n) aborting |-> busy;
  endproperty
  assert property (aborting_is_busy);

  // interrupts: a hardware set wins over a clear in the same cycle
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < `ICU_INT_BITS; bit_index++) begin : g_int
      property set_wins;
        @(posedge clk) disable iff (!rst_n) int_set[bit_index] |=> int_status_reg[bit_index];
      endproperty
      assert property (set_wins);
    end
  endgenerate

  property irq_is_enabled_status;
    @(posedge clk) disable iff (!rst_n) irq == |(int_status_reg & int_enable_reg);
  endproperty
  assert property (irq_is_enabled_status);

  property halt_sets_halted;
    @(posedge clk) disable iff (!rst_n) halt_set |=> halted_reg;
  endproperty
  assert property (halt_sets_halted);

  property enable_clear_wins;
    @(posedge clk) disable iff (!rst_n) enable_clear |=> !enable_reg;
  endproperty
  assert property (enable_clear_wins);

  // counters saturate at 2^32 - 1
  logic [6:0] clear_writes;

  assign clear_writes = {7{s_apb_psel && s_apb_penable && s_apb_pwrite}} & {
    s_apb_paddr[11:2] == `ICU_REG_CNT_FAILED >> 2,
    s_apb_paddr[11:2] == `ICU_REG_CNT_DONE >> 2,
    s_apb_paddr[11:2] == `ICU_REG_CNT_LOSSLESS >> 2,
    s_apb_paddr[11:2] == `ICU_REG_CNT_WR_ERR >> 2,
    s_apb_paddr[11:2] == `ICU_REG_CNT_RD_ERR >> 2,
    s_apb_paddr[11:2] == `ICU_REG_CNT_ECC_UNCORR >> 2,
    s_apb_paddr[11:2] == `ICU_REG_CNT_ECC_CORR >> 2
  };

  // events of each counter, four bits apiece
  logic [27:0] event_counts;

  assign event_counts = {
    3'd0,
    event_failed,
    3'd0,
    event_done,
    3'd0,
    event_lossless,
    1'b0,
    event_write_error,
    1'b0,
    event_read_error,
    event_ecc_uncorr,
    event_ecc_corr
  };

  // Compare registered copies in a plain loop. Verilator makes one past register for a |=> or $past of a net
  // declared in a generate loop and takes it from the first iteration, so per-counter properties checked every
  // counter against the clear of CNT_ECC_CORR.
  logic [32*7-1:0] previous_counters;
  logic [6:0] previous_clears;
  logic [27:0] previous_events;
  logic previous_running;
  logic [6:0] wrapped;
  logic [6:0] left_maximum;
  logic [6:0] clear_lost_events;

  always_ff @(posedge clk) begin
    previous_counters <= counters;
    previous_clears   <= clear_writes;
    previous_events   <= event_counts;
    previous_running  <= rst_n;
  end

  always_comb begin
    for (int index = 0; index < 7; index++) begin
      wrapped[index] = !previous_clears[index] && (counters[32*index+:32] < previous_counters[32*index+:32]);
      left_maximum[index] = !previous_clears[index] && (previous_counters[32*index+:32] == 32'hFFFF_FFFF) &&
          (counters[32*index+:32] != 32'hFFFF_FFFF);
      clear_lost_events[index] = previous_clears[index] &&
          (counters[32*index+:32] != {28'd0, previous_events[4*index+:4]});
    end
  end

  property counter_never_wraps;
    @(posedge clk) disable iff (!rst_n) previous_running |-> wrapped == 7'd0;
  endproperty
  assert property (counter_never_wraps);

  property counter_holds_maximum;
    @(posedge clk) disable iff (!rst_n) previous_running |-> left_maximum == 7'd0;
  endproperty
  assert property (counter_holds_maximum);

  property counter_clear_loads_events;
    @(posedge clk) disable iff (!rst_n) previous_running |-> clear_lost_events == 7'd0;
  endproperty
  assert property (counter_clear_loads_events);

endmodule

bind icu_regs icu_regs_chk u_chk (
    .counters({
      counter_reg[6],
      counter_reg[5],
      counter_reg[4],
      counter_reg[3],
      counter_reg[2],
      counter_reg[1],
      counter_reg[0]
    }),
    .*
);
