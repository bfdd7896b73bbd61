// Model of fakeregfile_64x64 for the traffic proof, holding only its first words
module fakeregfile_64x64 #(
    parameter int unsigned KEEP_WORDS = 1
) (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  // Words at KEEP_WORDS and above are not stored. A write to them is dropped
  // and a read returns X, which the simulated prefix keeps as unknown. From
  // the last simulated cycle on the harness asserts that no such access
  // comes, so the model behaves exactly like the macro there.
  logic [63:0] mem_r       [KEEP_WORDS];
  logic [63:0] any_word;
  logic        stray_read;
  logic        stray_write;

  assign any_word    = 'x;
  assign stray_read  = ren_in && (32'(raddr_in) >= KEEP_WORDS);
  assign stray_write = wen_in && (32'(waddr_in) >= KEEP_WORDS);

  always_ff @(posedge wclk) begin
    if (wen_in && (32'(waddr_in) < KEEP_WORDS)) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= stray_read ? any_word : mem_r[raddr_in];
    end
  end

endmodule
