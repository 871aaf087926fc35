// Testbench taps on the receive front and the copy-back

module jbf_tb_tap
  import jbf_pkg::*;
(
  input logic       clk,
  input logic       core_rst_n,
  input afe_event_t afe_all_event_q,
  input logic       regs_seq_copy_busy_q
);

  import "DPI-C" function void jbf_tb_tap_event(
    input int overflow,
    input int copy_busy
  );

  logic copy_busy_q;

  // Report overflow pulses and copy-back edges as they are sampled
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      copy_busy_q <= 1'b0;
    end else begin
      copy_busy_q <= regs_seq_copy_busy_q;
      if (afe_all_event_q.overflow != '0 || regs_seq_copy_busy_q != copy_busy_q) begin
        jbf_tb_tap_event(int'(afe_all_event_q.overflow), int'(regs_seq_copy_busy_q));
      end
    end
  end

endmodule

bind jbf_top jbf_tb_tap u_tb_tap (.*);
