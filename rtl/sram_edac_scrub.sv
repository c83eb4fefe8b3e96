// Scrubber of sram_edac: one read falls due every SCRUB_INTERVAL cycles,
// counted from the due time, walking SCRUB_START to SCRUB_END and wrapping.
// The range is taken at each wrap, and followed while scrubbing is off.
module sram_edac_scrub
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W   = 19,
    parameter  int unsigned BANKS    = 2,
    localparam int unsigned MemAddrW = ADDR_W + 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                regs_scrub_en_i,
    input  logic [        15:0] regs_scrub_interval_i,
    input  logic [MemAddrW-1:0] regs_scrub_start_i,
    input  logic [MemAddrW-1:0] regs_scrub_end_i,
    // Due read to the pin sequencer, granted at an operation boundary
    output logic                scrub_seq_req_o,
    output logic [MemAddrW-1:0] scrub_seq_addr_o,
    input  logic                seq_scrub_grant_i,
    // SCRUB_STATUS and SCRUB_PASSES
    output logic [MemAddrW-1:0] scrub_regs_next_addr_o,
    output logic [        31:0] scrub_regs_passes_o,
    output logic                tmr_mismatch_o
);

  localparam logic [31:0] PassesMax = '1;
  localparam logic [MemAddrW-1:0] EndReset = MemAddrW'(BANKS * (2 ** ADDR_W) - 1);

  typedef struct packed {
    logic [15:0]         timer;
    logic                pending;
    logic [MemAddrW-1:0] addr;
    logic [MemAddrW-1:0] range_end;
  } scrub_state_t;

  localparam scrub_state_t ScrubReset = '{
      timer: '0,
      pending: 1'b0,
      addr: '0,
      range_end: EndReset
  };

  scrub_state_t scrub_q;
  scrub_state_t scrub_d;

  iv_tmr_reg #(
      .WIDTH      ($bits(scrub_state_t)),
      .RESET_VALUE(ScrubReset)
  ) u_state_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (scrub_d),
      .q_o       (scrub_q),
      .mismatch_o(tmr_mismatch_o)
  );

  logic timer_due;
  logic scrub_wrap;

  // The interval may shrink below the running count: due at once then.
  assign timer_due  = regs_scrub_en_i && (scrub_q.timer >= (regs_scrub_interval_i - 16'd1));
  assign scrub_wrap = seq_scrub_grant_i && (scrub_q.addr >= scrub_q.range_end);

  always_comb begin
    scrub_d = scrub_q;
    if (!regs_scrub_en_i) begin
      scrub_d.timer = '0;
    end else if (timer_due) begin
      scrub_d.timer = '0;
    end else begin
      scrub_d.timer = scrub_q.timer + 16'd1;
    end
    // A due read is requested until granted, even if scrubbing is disabled
    // meanwhile: a request is never withdrawn.
    if (timer_due) begin
      scrub_d.pending = 1'b1;
    end else if (seq_scrub_grant_i) begin
      scrub_d.pending = 1'b0;
    end
    if (seq_scrub_grant_i) begin
      if (scrub_wrap) begin
        scrub_d.addr = regs_scrub_start_i;
        scrub_d.range_end = regs_scrub_end_i;
      end else begin
        scrub_d.addr = scrub_q.addr + MemAddrW'(1);
      end
    end else if (!regs_scrub_en_i && !scrub_q.pending) begin
      // Off: a pass starts afresh at SCRUB_START when scrubbing is enabled.
      scrub_d.addr = regs_scrub_start_i;
      scrub_d.range_end = regs_scrub_end_i;
    end
  end

  logic [31:0] passes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q <= '0;
    end else if (scrub_wrap && (passes_q != PassesMax)) begin
      passes_q <= passes_q + 32'd1;
    end
  end

  assign scrub_seq_req_o = scrub_q.pending;
  assign scrub_seq_addr_o = scrub_q.addr;
  assign scrub_regs_next_addr_o = scrub_q.addr;
  assign scrub_regs_passes_o = passes_q;

endmodule
