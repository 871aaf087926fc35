// Single-port RAM abstraction

// This module replaces rtl/jbf_ram_sp.sv in the ring proof. It keeps the word
// of one address, which the harness ties to the tracked sample, and returns a
// free value for every other address. A fault that writes or reads the
// tracked sample at the wrong address therefore shows up as wrong data.
module jbf_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  logic [AddrW-1:0] track_addr_q;
  logic [Width-1:0] track_word_q;
  (* anyseq *)logic [Width-1:0] other_word;

  // Hold the tracked address for the whole run
  always_ff @(posedge clk) track_addr_q <= track_addr_q;

  // Model a registered read that holds during writes
  always_ff @(posedge clk) begin
    if (ce && we && addr == track_addr_q) begin
      track_word_q <= wdata;
    end
    if (ce && !we) begin
      rdata <= (addr == track_addr_q) ? track_word_q : other_word;
    end
  end

endmodule
