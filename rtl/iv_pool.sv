// Register pool: the SRAM macros behind their wrapper, read capture flops and
// SECDED decode. A read granted in cycle t is captured at the end of t+1 and
// its corrected response is visible in t+3; writes produce no response. The
// read's source and tag are shown a cycle early, in t+2, while it decodes.
module iv_pool
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  pool_grant_t arb_pool_grant_i,
    output pool_rsp_t   pool_rsp_o,
    // The read in the decode stage, straight from the capture flops, so the
    // lane datapath can set up its selects for the response of the next cycle.
    output logic        pool_dp_valid_dec_o,
    output src_e        pool_dp_src_dec_o,
    output cmd_tag_t    pool_dp_tag_dec_o
);

  // What travels with a read from the port to the response.
  // The valid bits are separate flops with reset; these fields need none.
  typedef struct packed {
    src_e                src;
    logic [RegAddrW-1:0] addr;
    cmd_tag_t            tag;
  } read_info_t;

  // ---------------------------------------------------------------------------
  // PORT: the granted access drives the macros directly
  // ---------------------------------------------------------------------------
  logic [CodeW-1:0] sram_rdata;
  logic             grant_write;
  logic             grant_read;

  assign grant_write = arb_pool_grant_i.valid && arb_pool_grant_i.we;
  assign grant_read  = arb_pool_grant_i.valid && !arb_pool_grant_i.we;

  iv_sram_wrap #(
      .NREG(NREG)
  ) u_sram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cs_i   (arb_pool_grant_i.valid),
      .we_i   (arb_pool_grant_i.we),
      .addr_i (arb_pool_grant_i.addr),
      .wdata_i(arb_pool_grant_i.wdata),
      .rdata_o(sram_rdata)
  );

  // ---------------------------------------------------------------------------
  // MEM: the macro access is in flight
  // ---------------------------------------------------------------------------
  logic       read_valid_mem_q;
  read_info_t read_mem_q;
  logic       write_hit_mem;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_mem_q <= 1'b0;
    end else begin
      read_valid_mem_q <= grant_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_read) begin
      read_mem_q.src  <= arb_pool_grant_i.src;
      read_mem_q.addr <= arb_pool_grant_i.addr;
      read_mem_q.tag  <= arb_pool_grant_i.tag;
    end
  end

  // A write granted while a read is in flight makes its word stale: the fix
  // queue must not write the corrected copy back over the new data.
  assign write_hit_mem = read_valid_mem_q && grant_write &&
      (arb_pool_grant_i.addr == read_mem_q.addr);

  // ---------------------------------------------------------------------------
  // RDC: the macro output goes straight into the capture flops
  // ---------------------------------------------------------------------------
  logic                   read_valid_rdc_q;
  read_info_t             read_rdc_q;
  logic                   stale_rdc_q;
  logic       [CodeW-1:0] codeword_rdc_q;
  logic                   write_hit_rdc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_rdc_q <= 1'b0;
    end else begin
      read_valid_rdc_q <= read_valid_mem_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_mem_q) begin
      read_rdc_q     <= read_mem_q;
      stale_rdc_q    <= write_hit_mem;
      codeword_rdc_q <= sram_rdata;
    end
  end

  assign write_hit_rdc = read_valid_rdc_q && grant_write &&
      (arb_pool_grant_i.addr == read_rdc_q.addr);

  assign pool_dp_valid_dec_o = read_valid_rdc_q;
  assign pool_dp_src_dec_o = read_rdc_q.src;
  assign pool_dp_tag_dec_o = read_rdc_q.tag;

  // ---------------------------------------------------------------------------
  // DEC: syndrome and correction, registered response
  // ---------------------------------------------------------------------------
  logic       [ DataW-1:0] dec_data;
  logic       [ CodeW-1:0] dec_codeword;
  logic       [CheckW-1:0] dec_syndrome;
  logic                    dec_corrected;
  logic                    dec_uncorrectable;
  logic                    rsp_valid_dec_q;
  read_info_t              rsp_info_dec_q;
  logic       [ DataW-1:0] rsp_data_dec_q;
  logic       [ CodeW-1:0] rsp_codeword_dec_q;
  logic                    rsp_corrected_dec_q;
  logic                    rsp_uncorrectable_dec_q;
  logic       [CheckW-1:0] rsp_syndrome_dec_q;
  logic                    rsp_stale_dec_q;

  iv_secded_dec u_secded_dec (
      .codeword_i     (codeword_rdc_q),
      .data_o         (dec_data),
      .codeword_o     (dec_codeword),
      .syndrome_o     (dec_syndrome),
      .corrected_o    (dec_corrected),
      .uncorrectable_o(dec_uncorrectable)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_dec_q <= 1'b0;
    end else begin
      rsp_valid_dec_q <= read_valid_rdc_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_rdc_q) begin
      rsp_info_dec_q          <= read_rdc_q;
      rsp_data_dec_q          <= dec_data;
      rsp_codeword_dec_q      <= dec_codeword;
      rsp_corrected_dec_q     <= dec_corrected;
      rsp_uncorrectable_dec_q <= dec_uncorrectable;
      rsp_syndrome_dec_q      <= dec_syndrome;
      rsp_stale_dec_q         <= stale_rdc_q || write_hit_rdc;
    end
  end

  always_comb begin
    pool_rsp_o.valid         = rsp_valid_dec_q;
    pool_rsp_o.src           = rsp_info_dec_q.src;
    pool_rsp_o.addr          = rsp_info_dec_q.addr;
    pool_rsp_o.tag           = rsp_info_dec_q.tag;
    pool_rsp_o.data          = rsp_data_dec_q;
    pool_rsp_o.codeword      = rsp_codeword_dec_q;
    pool_rsp_o.corrected     = rsp_corrected_dec_q;
    pool_rsp_o.uncorrectable = rsp_uncorrectable_dec_q;
    pool_rsp_o.syndrome      = rsp_syndrome_dec_q;
    pool_rsp_o.stale         = rsp_stale_dec_q;
  end

endmodule
