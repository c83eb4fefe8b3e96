// Behavioural model of an IHP SG13G2 single-port SRAM macro with bit mask and
// BIST port, shared by the per-size macro models. The array is `memory`; a
// per-bit written flag makes a read of a never-written bit return X.
module iv_sram_model_core #(
    parameter  int unsigned WORDS = 512,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = $clog2(WORDS)
) (
    input  logic             clk_i,
    input  logic             men_i,
    input  logic             wen_i,
    input  logic             ren_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] din_i,
    input  logic [WIDTH-1:0] bm_i,
    input  logic             dly_i,
    input  logic             bist_clk_i,
    input  logic             bist_en_i,
    input  logic             bist_men_i,
    input  logic             bist_wen_i,
    input  logic             bist_ren_i,
    input  logic [AddrW-1:0] bist_addr_i,
    input  logic [WIDTH-1:0] bist_din_i,
    input  logic [WIDTH-1:0] bist_bm_i,
    output logic [WIDTH-1:0] dout_o
);

  // Storage and its written flags, public for backdoor access from tests.
  logic [WIDTH-1:0] memory       [WORDS];
  logic [WIDTH-1:0] written      [WORDS];

  // The BIST port replaces the functional port, clock included, while
  // BIST_EN is set; the datasheet forbids accesses around the switch.
  logic             port_clk;
  logic             port_men;
  logic             port_wen;
  logic             port_ren;
  logic [AddrW-1:0] port_addr;
  logic [WIDTH-1:0] port_din;
  logic [WIDTH-1:0] port_bm;
  logic [WIDTH-1:0] stored_word;
  logic [WIDTH-1:0] stored_known;
  logic [WIDTH-1:0] merged_word;
  logic [WIDTH-1:0] merged_known;
  logic [WIDTH-1:0] unknown_word;

  assign port_clk = bist_en_i ? bist_clk_i : clk_i;
  assign port_men = bist_en_i ? bist_men_i : men_i;
  assign port_wen = bist_en_i ? bist_wen_i : wen_i;
  assign port_ren = bist_en_i ? bist_ren_i : ren_i;
  assign port_addr = bist_en_i ? bist_addr_i : addr_i;
  assign port_din = bist_en_i ? bist_din_i : din_i;
  assign port_bm = bist_en_i ? bist_bm_i : bm_i;

  assign unknown_word = 'x;
  assign stored_word = memory[port_addr];
  assign stored_known = written[port_addr];
  assign merged_word = (stored_word & ~port_bm) | (port_din & port_bm);
  assign merged_known = stored_known | port_bm;

  // Power-up: the cell contents are unknown and nothing has been written yet.
  initial begin
    for (int word = 0; word < WORDS; word++) begin
      written[word] = '0;
    end
  end

  // A plain always block: the initial block and test backdoors write the
  // array too, which always_ff forbids.
  always @(posedge port_clk) begin
    if (port_men && port_wen) begin
      memory[port_addr]  <= merged_word;
      written[port_addr] <= merged_known;
    end
  end

  // Registered output, held until the next read; a write-through shows the
  // word as written.
  always_ff @(posedge port_clk) begin
    if (port_men && port_ren) begin
      if (port_wen) begin
        dout_o <= (merged_word & merged_known) | (unknown_word & ~merged_known);
      end else begin
        dout_o <= (stored_word & stored_known) | (unknown_word & ~stored_known);
      end
    end
  end

  // The datasheet makes A_DLY = 1 mandatory for every access.
  a_dly_tied_high :
  assert property (@(posedge port_clk) !port_men || dly_i)
  else $error("A_DLY must be tied to 1");

endmodule
