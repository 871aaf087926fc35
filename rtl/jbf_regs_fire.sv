// Firing table banks and copy-back

module jbf_regs_fire
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB side, always the shadow bank
    input  logic                    apb_fire_start,
    input  logic                    apb_fire_write,
    input  logic [FiringIndexW-1:0] apb_fire_addr,
    input  logic [    ApbDataW-1:0] apb_fire_wdata,
    output logic                    fire_apb_rdata_valid_q,
    output logic [    ApbDataW-1:0] fire_apb_rdata,

    // Sequencer side, always the active bank
    input  logic                             seq_regs_fire_req_q,
    input  logic          [FiringIndexW-1:0] seq_regs_fire_addr_q,
    output logic                             regs_seq_fire_valid_q,
    output firing_entry_t                    regs_seq_fire_entry_q,

    // Swap
    input  logic seq_regs_swap_apply_q,
    output logic fire_copy_busy_q
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Macros = 4;
  localparam int unsigned MacroW = 2;
  localparam int unsigned MacroAddrW = 8;
  localparam int unsigned MacroDepth = 256;

  logic bank_active_q;

  logic [Banks-1:0][Macros-1:0] macro_ce;
  logic [Banks-1:0][Macros-1:0] macro_we;
  logic [Banks-1:0][Macros-1:0][MacroAddrW-1:0] macro_addr;
  logic [Banks-1:0][Macros-1:0][ApbDataW-1:0] macro_wdata;
  logic [Banks-1:0][Macros-1:0][ApbDataW-1:0] macro_rdata;

  logic copy_read_busy_q;
  logic [MacroAddrW-1:0] copy_read_addr_q;
  logic copy_read;
  logic copy_read_d1_q;
  logic [MacroAddrW-1:0] copy_addr_d1_q;
  logic copy_write_d2_q;
  logic [MacroAddrW-1:0] copy_addr_d2_q;
  logic [Macros-1:0][ApbDataW-1:0] copy_data_d2_q;

  logic seq_read_d1_q;
  logic seq_bank_d1_q;
  logic [MacroW-1:0] seq_macro_d1_q;

  logic apb_read_d1_q;
  logic apb_bank_d1_q;
  logic [MacroW-1:0] apb_macro_d1_q;

  // Bank select, flipped by every swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_q <= 1'b0;
    end else if (seq_regs_swap_apply_q) begin
      bank_active_q <= !bank_active_q;
    end
  end

  // Copy-back read address, stalled by sequencer reads
  assign copy_read = copy_read_busy_q && !seq_regs_fire_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_read_busy_q <= 1'b0;
      copy_read_addr_q <= '0;
    end else if (seq_regs_swap_apply_q) begin
      copy_read_busy_q <= 1'b1;
      copy_read_addr_q <= '0;
    end else if (copy_read) begin
      copy_read_busy_q <= copy_read_addr_q != MacroAddrW'(MacroDepth - 1);
      copy_read_addr_q <= copy_read_addr_q + 1'b1;
    end
  end

  // Copy-back pipeline, read then register then write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_read_d1_q  <= 1'b0;
      copy_write_d2_q <= 1'b0;
    end else begin
      copy_read_d1_q  <= copy_read;
      copy_write_d2_q <= copy_read_d1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_read) begin
      copy_addr_d1_q <= copy_read_addr_q;
    end
    if (copy_read_d1_q) begin
      copy_addr_d2_q <= copy_addr_d1_q;
      copy_data_d2_q <= macro_rdata[bank_active_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_copy_busy_q <= 1'b0;
    end else if (seq_regs_swap_apply_q) begin
      fire_copy_busy_q <= 1'b1;
    end else if (copy_write_d2_q && copy_addr_d2_q == MacroAddrW'(MacroDepth - 1)) begin
      fire_copy_busy_q <= 1'b0;
    end
  end

  // Route every macro port
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int m = 0; m < Macros; m++) begin
        macro_ce[b][m] = 1'b0;
        macro_we[b][m] = 1'b0;
        macro_addr[b][m] = apb_fire_addr[MacroAddrW-1:0];
        macro_wdata[b][m] = apb_fire_wdata;
        if (b == int'(bank_active_q)) begin
          if (seq_regs_fire_req_q) begin
            macro_ce[b][m]   = seq_regs_fire_addr_q[FiringIndexW-1-:MacroW] == MacroW'(m);
            macro_addr[b][m] = seq_regs_fire_addr_q[MacroAddrW-1:0];
          end else begin
            macro_ce[b][m]   = copy_read;
            macro_addr[b][m] = copy_read_addr_q;
          end
        end else begin
          if (copy_write_d2_q) begin
            macro_ce[b][m] = 1'b1;
            macro_we[b][m] = 1'b1;
            macro_addr[b][m] = copy_addr_d2_q;
            macro_wdata[b][m] = copy_data_d2_q[m];
          end else begin
            macro_ce[b][m] = apb_fire_start && apb_fire_addr[FiringIndexW-1-:MacroW] == MacroW'(m);
            macro_we[b][m] = apb_fire_write;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar m = 0; m < Macros; m++) begin : g_macro
      jbf_ram_sp #(
          .Depth(MacroDepth),
          .Width(ApbDataW)
      ) u_ram (
          .clk  (clk),
          .ce   (macro_ce[b][m]),
          .we   (macro_we[b][m]),
          .addr (macro_addr[b][m]),
          .wdata(macro_wdata[b][m]),
          .rdata(macro_rdata[b][m])
      );
    end
  end

  // Sequencer read, two cycles from request to entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_read_d1_q <= 1'b0;
      regs_seq_fire_valid_q <= 1'b0;
    end else begin
      seq_read_d1_q <= seq_regs_fire_req_q;
      regs_seq_fire_valid_q <= seq_read_d1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_regs_fire_req_q) begin
      seq_bank_d1_q  <= bank_active_q;
      seq_macro_d1_q <= seq_regs_fire_addr_q[FiringIndexW-1-:MacroW];
    end
  end

  // Reset the entry, so that the port is known before the first read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_seq_fire_entry_q <= '0;
    end else if (seq_read_d1_q) begin
      regs_seq_fire_entry_q <= macro_rdata[seq_bank_d1_q][seq_macro_d1_q];
    end
  end

  // APB read data, registered by the APB slave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_read_d1_q <= 1'b0;
    end else begin
      apb_read_d1_q <= apb_fire_start && !apb_fire_write;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_fire_start) begin
      apb_bank_d1_q  <= !bank_active_q;
      apb_macro_d1_q <= apb_fire_addr[FiringIndexW-1-:MacroW];
    end
  end

  assign fire_apb_rdata_valid_q = apb_read_d1_q;
  assign fire_apb_rdata = macro_rdata[apb_bank_d1_q][apb_macro_d1_q];

endmodule
