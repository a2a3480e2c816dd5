// Issue checks: same-line spacing, closed windows, port order and disjoint ports.
module bbk_acc_issue_sva #(
    parameter BANKS       = 4,
    parameter PORTS       = 4,
    parameter GROUPS      = 24,
    parameter BANK_ADDR_W = 8
) (
    input logic                         clk,
    input logic                         rst,
    input logic [BANKS-1:0]             bank_valid,
    input logic [BANKS-1:0]             bank_write,
    input logic [BANKS*BANK_ADDR_W-1:0] bank_addr,
    input logic [GROUPS-1:0]            win,
    input logic [GROUPS-1:0]            open_reg,
    input logic [GROUPS-1:0]            port_block,
    input logic [PORTS-1:0]             ports_reg  [GROUPS]
);

  localparam SPACING = 6;

  // PORTS OF THE GROUPS ISSUING TOGETHER
  logic [PORTS-1:0] ports_union;
  int ports_total;
  always_comb begin
    ports_union = '0;
    ports_total = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (win[g]) begin
        ports_union |= ports_reg[g];
        ports_total += $countones(ports_reg[g]);
      end
    end
  end

  p_disjoint_ports : assert property (@(posedge clk) disable iff (rst) $countones(ports_union) == ports_total);
  p_closed_window : assert property (@(posedge clk) disable iff (rst) (win & open_reg) == '0);
  p_port_order : assert property (@(posedge clk) disable iff (rst) (win & port_block) == '0);

  // SAME-LINE SPACING
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_bank
      logic [SPACING-2:0] seen_valid;
      logic [BANK_ADDR_W-1:0] seen_addr[SPACING-1];
      logic repeat_hit;
      wire [BANK_ADDR_W-1:0] addr = bank_addr[BANK_ADDR_W*bank+:BANK_ADDR_W];
      wire update = bank_valid[bank] & bank_write[bank];

      always_ff @(posedge clk) begin
        if (rst) seen_valid <= '0;
        else seen_valid <= {seen_valid[SPACING-3:0], update};
        seen_addr[0] <= addr;
        for (int k = 1; k < SPACING - 1; k++) seen_addr[k] <= seen_addr[k-1];
      end

      always_comb begin
        repeat_hit = 1'b0;
        for (int k = 0; k < SPACING - 1; k++) begin
          if (seen_valid[k] && seen_addr[k] == addr) repeat_hit = 1'b1;
        end
      end

      p_line_spacing : assert property (@(posedge clk) disable iff (rst) update |-> !repeat_hit);
    end
  endgenerate

endmodule

bind bbk_acc_sched bbk_acc_issue_sva #(
    .BANKS      (BANKS),
    .PORTS      (PORTS),
    .GROUPS     (GROUPS),
    .BANK_ADDR_W(BANK_ADDR_W)
) u_issue_sva (
    .clk       (clk),
    .rst       (rst),
    .bank_valid(bank_valid),
    .bank_write(bank_write),
    .bank_addr (bank_addr),
    .win       (win),
    .open_reg  (open_reg),
    .port_block(port_block),
    .ports_reg (ports_reg)
);
