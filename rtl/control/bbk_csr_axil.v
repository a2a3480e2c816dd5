// AXI4-Lite channels of the register file, one write and one read outstanding.
module bbk_csr_axil (
    clk,
    rst,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    wr_fire,
    wr_index,
    wr_data,
    wr_mask,
    wr_ok,
    wr_next_fire,
    wr_next_index,
    wr_next_data,
    wr_next_mask,
    rd_index,
    rd_ok,
    rd_counter,
    rd_value,
    cnt_rd_start,
    cnt_rd_done,
    cnt_rd_data
);

  localparam [1:0] RESP_OKAY = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'd2;

  input wire clk;
  input wire rst;
  input wire [15:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [15:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire wr_fire;
  output wire [15:2] wr_index;
  output wire [31:0] wr_data;
  output wire [31:0] wr_mask;
  input wire wr_ok;
  output wire wr_next_fire;
  output wire [15:2] wr_next_index;
  output wire [31:0] wr_next_data;
  output wire [31:0] wr_next_mask;
  output wire [15:2] rd_index;
  input wire rd_ok;
  input wire rd_counter;
  input wire [31:0] rd_value;
  output wire cnt_rd_start;
  input wire cnt_rd_done;
  input wire [31:0] cnt_rd_data;

  // Registers are word aligned, so the two low address bits are ignored.
  wire unused_addr_bits = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // WRITE CHANNELS
  reg aw_held_reg;
  reg [15:2] aw_addr_reg;
  reg w_held_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg b_valid_reg;
  reg [1:0] b_resp_reg;

  wire do_write = aw_held_reg && w_held_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      aw_addr_reg <= 14'd0;
      w_held_reg  <= 1'b0;
      w_data_reg  <= 32'd0;
      w_strb_reg  <= 4'd0;
      b_valid_reg <= 1'b0;
      b_resp_reg  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr[15:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end
      if (do_write) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        b_valid_reg <= 1'b1;
        b_resp_reg  <= wr_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  assign s_axil_awready = !rst && !aw_held_reg && !b_valid_reg;
  assign s_axil_wready = !rst && !w_held_reg && !b_valid_reg;
  assign s_axil_bvalid = !rst && b_valid_reg;
  assign s_axil_bresp = b_resp_reg;
  assign wr_fire = do_write && wr_ok;
  assign wr_index = aw_addr_reg;
  assign wr_data = w_data_reg;
  assign wr_mask = {{8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}};

  // NEXT WRITE
  // The write that fires in the next cycle, for outputs registered from the
  // contents that a write leaves.
  wire aw_accept = s_axil_awvalid && s_axil_awready;
  wire w_accept = s_axil_wvalid && s_axil_wready;
  wire [3:0] w_strb_next = w_accept ? s_axil_wstrb : w_strb_reg;

  assign wr_next_fire = (aw_accept || (aw_held_reg && !do_write)) && (w_accept || (w_held_reg && !do_write));
  assign wr_next_index = aw_accept ? s_axil_awaddr[15:2] : aw_addr_reg;
  assign wr_next_data = w_accept ? s_axil_wdata : w_data_reg;
  assign wr_next_mask = {
    {8{w_strb_next[3]}}, {8{w_strb_next[2]}}, {8{w_strb_next[1]}}, {8{w_strb_next[0]}}
  };

  // READ CHANNEL
  // A register is sampled the cycle after the address is taken. A counter
  // read is handed to the counter unit and answered when its value returns.
  reg ar_held_reg;
  reg [15:2] ar_addr_reg;
  reg counter_wait_reg;
  reg r_valid_reg;
  reg [31:0] r_data_reg;
  reg [1:0] r_resp_reg;

  wire counter_read = ar_held_reg && rd_ok && rd_counter;

  always @(posedge clk) begin
    if (rst) begin
      ar_held_reg <= 1'b0;
      ar_addr_reg <= 14'd0;
      counter_wait_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      r_data_reg <= 32'd0;
      r_resp_reg <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_reg <= 1'b1;
        ar_addr_reg <= s_axil_araddr[15:2];
      end
      if (ar_held_reg) begin
        ar_held_reg <= 1'b0;
        if (counter_read) begin
          counter_wait_reg <= 1'b1;
        end else begin
          r_valid_reg <= 1'b1;
          r_data_reg  <= rd_ok ? rd_value : 32'd0;
          r_resp_reg  <= rd_ok ? RESP_OKAY : RESP_SLVERR;
        end
      end else if (counter_wait_reg) begin
        if (cnt_rd_done) begin
          counter_wait_reg <= 1'b0;
          r_valid_reg <= 1'b1;
          r_data_reg <= cnt_rd_data;
          r_resp_reg <= RESP_OKAY;
        end
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  assign s_axil_arready = !rst && !ar_held_reg && !counter_wait_reg && !r_valid_reg;
  assign s_axil_rvalid = !rst && r_valid_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = r_resp_reg;
  assign rd_index = ar_addr_reg;
  assign cnt_rd_start = counter_read;

endmodule
