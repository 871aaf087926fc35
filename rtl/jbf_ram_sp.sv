// Single-port RAM wrapper

module jbf_ram_sp #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk,
  input  logic             ce,
  input  logic             we,
  input  logic [AddrW-1:0] addr,
  input  logic [Width-1:0] wdata,
  output logic [Width-1:0] rdata
);

`ifdef JBF_ASAP7
  if (Depth == 256 && Width == 32) begin : g_fakeram
    fakeram7_256x32 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
    );
  end else begin : g_unsupported
    $error("jbf_ram_sp: no ASAP7 macro for this shape");
  end
`else
  logic [Width-1:0] mem[Depth];

  // Model the macro: registered read, write-first not defined
  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end
`endif

endmodule
