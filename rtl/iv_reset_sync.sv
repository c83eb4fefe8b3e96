// Reset synchronizer wrapper: asserts asynchronously, releases on the second
// clock edge so every flop leaves reset in the same cycle. The keep
// attributes stop synthesis from merging two instances into one, so each
// drives its own net.
module iv_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_sync_no
);

  (* keep *)logic rst_meta_q;
  (* keep *)logic rst_sync_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_sync_no = rst_sync_q;

endmodule
