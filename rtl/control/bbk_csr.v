// AXI4-Lite register file, shadow job entry, counters and interrupt.
module bbk_csr #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter LANES = 64,
    parameter BANKS = 4
) (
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
    irq,
    cfg_enable,
    cfg_udp_port,
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cmd_valid,
    cmd_op,
    cmd_job,
    cmd_entry,
    cmd_tpl,
    cmd_busy,
    cmd_done,
    cmd_result,
    load_valid,
    load_entry,
    load_tpl,
    stat_clear_valid,
    stat_clear_job,
    teardown_done,
    drop_valid,
    drop_reason,
    pay_level,
    stat_valid,
    stat_job,
    stat_kind,
    timeout_valid,
    timeout_job,
    timeout_slot,
    ecc_corrected,
    ecc_uncorrectable,
    res_sent_valid,
    res_sent_job,
    discard_valid,
    discard_job,
    reply_drop,
    job_live,
    job_down
);

  `include "bbk_defs.vh"

  // REGISTER MAP
  localparam [15:0] A_ID = 16'h0000;
  localparam [15:0] A_PARAMS = 16'h0004;
  localparam [15:0] A_CTRL = 16'h0008;
  localparam [15:0] A_UDP_PORT = 16'h000C;
  localparam [15:0] A_MAC_LO = 16'h0010;
  localparam [15:0] A_MAC_HI = 16'h0014;
  localparam [15:0] A_IPV4 = 16'h0018;
  localparam [15:0] A_IPV6_0 = 16'h0020;
  localparam [15:0] A_IPV6_1 = 16'h0024;
  localparam [15:0] A_IPV6_2 = 16'h0028;
  localparam [15:0] A_IPV6_3 = 16'h002C;
  localparam [15:0] A_INT_STATUS = 16'h0030;
  localparam [15:0] A_INT_ENABLE = 16'h0034;
  localparam [15:0] A_CMD = 16'h0040;
  localparam [15:0] A_CMD_STATUS = 16'h0044;
  localparam [15:0] A_JOB_LIVE_LO = 16'h0048;
  localparam [15:0] A_JOB_LIVE_HI = 16'h004C;
  localparam [15:0] A_JOB_DOWN_LO = 16'h0050;
  localparam [15:0] A_JOB_DOWN_HI = 16'h0054;
  localparam [15:0] A_ECC_CORRECTED = 16'h0060;
  localparam [15:0] A_ECC_UNCORRECTABLE = 16'h0064;
  localparam [15:0] A_REPLY_DROPS = 16'h0068;
  localparam [15:0] A_TIMEOUT_EVENT = 16'h006C;
  localparam [15:0] A_TIMEOUT_POP = 16'h0070;
  localparam [15:0] A_TIMEOUT_LOST = 16'h0074;
  localparam [15:0] A_SHADOW = 16'h0080;
  localparam [15:0] A_PORT_BASE = 16'h0400;
  localparam [15:0] A_JOB_BASE = 16'h1000;
  localparam SHADOW_REGS = 23;
  localparam [5:0] PEAK_OFFSET = 6'h3C;
  localparam [31:0] ID_VALUE = 32'h4242_4B31;
  localparam INT_W = 6;
  localparam INT_TIMEOUT = 0;
  localparam INT_ECC_CORRECTED = 1;
  localparam INT_ECC_UNCORRECTABLE = 2;
  localparam INT_TEARDOWN_DONE = 3;
  localparam INT_CMD_DONE = 4;
  localparam INT_REPLY_DROP = 5;
  localparam [1:0] RESP_OKAY = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'd2;
  localparam KINDS = 8;
  localparam INC_W = $clog2(PORTS + 3);
  localparam LEVEL_W = 7;
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_COUNT_W = 5;
  localparam EVENT_W = JOB_W + SLOT_W;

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
  output wire irq;
  output wire cfg_enable;
  output wire [UDP_W-1:0] cfg_udp_port;
  output wire [MAC_W-1:0] cfg_mac;
  output wire [31:0] cfg_ipv4;
  output wire [IP_W-1:0] cfg_ipv6;
  output wire cmd_valid;
  output wire [2:0] cmd_op;
  output wire [JOB_W-1:0] cmd_job;
  output wire [JOB_ENTRY_W-1:0] cmd_entry;
  output wire [TPL_W-1:0] cmd_tpl;
  input wire cmd_busy;
  input wire cmd_done;
  input wire [2:0] cmd_result;
  input wire load_valid;
  input wire [JOB_ENTRY_W-1:0] load_entry;
  input wire [TPL_W-1:0] load_tpl;
  input wire stat_clear_valid;
  input wire [JOB_W-1:0] stat_clear_job;
  input wire teardown_done;
  input wire [PORTS-1:0] drop_valid;
  input wire [PORTS*DROP_W-1:0] drop_reason;
  input wire [PORTS*LEVEL_W-1:0] pay_level;
  input wire stat_valid;
  input wire [JOB_W-1:0] stat_job;
  input wire [STAT_W-1:0] stat_kind;
  input wire timeout_valid;
  input wire [JOB_W-1:0] timeout_job;
  input wire [SLOT_W-1:0] timeout_slot;
  input wire [2:0] ecc_corrected;
  input wire [2:0] ecc_uncorrectable;
  input wire [PORTS-1:0] res_sent_valid;
  input wire [PORTS*JOB_W-1:0] res_sent_job;
  input wire [PORTS-1:0] discard_valid;
  input wire [PORTS*JOB_W-1:0] discard_job;
  input wire reply_drop;
  input wire [JOBS-1:0] job_live;
  input wire [JOBS-1:0] job_down;

  // Registers are word aligned, so the two low address bits are ignored.
  wire unused_addr_bits = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  function [31:0] byte_mask;
    input [3:0] strb;
    begin
      byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    end
  endfunction

  function [31:0] shadow_mask;
    input [4:0] index;
    begin
      case (index)
        5'd2: shadow_mask = 32'h07FF_07FF;
        5'd3: shadow_mask = 32'hB3FF_0FFF;
        5'd5: shadow_mask = 32'hFFFF_00FF;
        5'd6: shadow_mask = 32'hFF3F_FFFF;
        5'd10, 5'd15, 5'd17, 5'd22: shadow_mask = 32'h0000_FFFF;
        default: shadow_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  // Unmapped holes are answered with SLVERR by both channels.
  function mapped;
    input [15:2] addr;
    reg [15:0] word;
    begin
      word = {addr, 2'b00};
      if (word >= A_JOB_BASE) begin
        mapped = ({10'd0, word[11:6]} < JOBS) && (word[15:12] == 4'h1) && !word[5];
      end else if (word >= A_PORT_BASE) begin
        mapped = (word[15:8] == 8'h04) && ({30'd0, word[7:6]} < PORTS)
            && ((word[5:2] >= 4'd1 && word[5:2] <= 4'd10) || word[5:0] == PEAK_OFFSET);
      end else if (word >= A_SHADOW) begin
        mapped = (word < A_SHADOW + 4 * SHADOW_REGS);
      end else begin
        case (word)
          A_ID, A_PARAMS, A_CTRL, A_UDP_PORT, A_MAC_LO, A_MAC_HI, A_IPV4, A_IPV6_0, A_IPV6_1,
          A_IPV6_2, A_IPV6_3, A_INT_STATUS, A_INT_ENABLE, A_CMD, A_CMD_STATUS, A_JOB_LIVE_LO,
          A_JOB_LIVE_HI, A_JOB_DOWN_LO, A_JOB_DOWN_HI, A_ECC_CORRECTED, A_ECC_UNCORRECTABLE,
          A_REPLY_DROPS, A_TIMEOUT_EVENT, A_TIMEOUT_POP, A_TIMEOUT_LOST:
          mapped = 1'b1;
          default: mapped = 1'b0;
        endcase
      end
    end
  endfunction

  // WRITE CHANNELS
  reg aw_held_reg;
  reg [15:2] aw_addr_reg;
  reg w_held_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg b_valid_reg;
  reg [1:0] b_resp_reg;
  reg busy_reg;

  wire do_write = aw_held_reg && w_held_reg;
  wire [15:0] wr_word = {aw_addr_reg, 2'b00};
  wire wr_mapped = mapped(aw_addr_reg);
  wire [31:0] wr_mask = byte_mask(w_strb_reg);
  wire cmd_refused = (busy_reg || cmd_busy);
  wire wr_ok = wr_mapped && !(wr_word == A_CMD && cmd_refused);
  wire wr_here = do_write && wr_ok;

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
  assign s_axil_wready  = !rst && !w_held_reg && !b_valid_reg;
  assign s_axil_bvalid  = !rst && b_valid_reg;
  assign s_axil_bresp   = b_resp_reg;

  // GLOBAL REGISTERS
  reg enable_reg;
  reg [UDP_W-1:0] udp_port_reg;
  reg [31:0] mac_lo_reg;
  reg [15:0] mac_hi_reg;
  reg [31:0] ipv4_reg;
  reg [31:0] ipv6_reg[0:3];
  reg [INT_W-1:0] int_enable_reg;
  reg [INT_W-1:0] int_status_reg;
  reg [JOB_W-1:0] cmd_status_job_reg;
  reg [2:0] cmd_status_result_reg;
  reg cmd_valid_reg;
  reg [2:0] cmd_op_reg;
  reg [JOB_W-1:0] cmd_job_reg;
  reg [31:0] shadow_reg[0:SHADOW_REGS-1];

  wire [INT_W-1:0] merged = w_data_reg[INT_W-1:0] & wr_mask[INT_W-1:0];
  wire wr_is_shadow = (wr_word >= A_SHADOW) && (wr_word < A_SHADOW + 4 * SHADOW_REGS);
  wire [4:0] shadow_index = wr_word[6:2];
  integer s;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= 1'b0;
      udp_port_reg <= {UDP_W{1'b0}};
      mac_lo_reg <= 32'd0;
      mac_hi_reg <= 16'd0;
      ipv4_reg <= 32'd0;
      int_enable_reg <= {INT_W{1'b0}};
      for (s = 0; s < 4; s = s + 1) begin
        ipv6_reg[s] <= 32'd0;
      end
    end else if (wr_here) begin
      case (wr_word)
        A_CTRL: enable_reg <= (enable_reg & !wr_mask[0]) | (w_data_reg[0] & wr_mask[0]);
        A_UDP_PORT:
        udp_port_reg <= ((udp_port_reg & ~wr_mask[15:0]) | (w_data_reg[15:0] & wr_mask[15:0]));
        A_MAC_LO: mac_lo_reg <= ((mac_lo_reg & ~wr_mask) | (w_data_reg & wr_mask));
        A_MAC_HI:
        mac_hi_reg <= ((mac_hi_reg & ~wr_mask[15:0]) | (w_data_reg[15:0] & wr_mask[15:0]));
        A_IPV4: ipv4_reg <= ((ipv4_reg & ~wr_mask) | (w_data_reg & wr_mask));
        A_IPV6_0: ipv6_reg[0] <= ((ipv6_reg[0] & ~wr_mask) | (w_data_reg & wr_mask));
        A_IPV6_1: ipv6_reg[1] <= ((ipv6_reg[1] & ~wr_mask) | (w_data_reg & wr_mask));
        A_IPV6_2: ipv6_reg[2] <= ((ipv6_reg[2] & ~wr_mask) | (w_data_reg & wr_mask));
        A_IPV6_3: ipv6_reg[3] <= ((ipv6_reg[3] & ~wr_mask) | (w_data_reg & wr_mask));
        A_INT_ENABLE: begin
          int_enable_reg <= (int_enable_reg & ~wr_mask[INT_W-1:0]) | merged;
        end
        default: begin
        end
      endcase
    end
  end

  // SHADOW ENTRY
  // A LOAD and a register write never meet, because software waits for the
  // command; if they do, the register write lands last.
  wire [31:0] load_word[0:SHADOW_REGS-1];
  assign load_word[0] = load_entry[J_MEMBERS+:32];
  assign load_word[1] = load_entry[J_MEMBERS+32+:32];
  assign load_word[2] = {5'd0, load_entry[J_RANGE+:RANGE_W], 6'd0, load_entry[J_BASE+:SLOT_W]};
  assign load_word[3] = {
    load_entry[J_INNER],
    1'b0,
    load_entry[J_OUT_PORT+:PORT_W],
    2'd0,
    load_entry[J_COUNT+:COUNT_W],
    4'd0,
    load_entry[J_OUT_TYPE+:TYPE_W],
    load_entry[J_OP+:OP_W],
    load_entry[J_IN_TYPE+:TYPE_W]
  };
  assign load_word[4] = {load_entry[J_PARENT_EPOCH+:EPOCH_W], load_entry[J_EPOCH+:EPOCH_W]};
  assign load_word[5] = {load_entry[J_TIMEOUT+:TIMEOUT_W], 8'd0, load_entry[J_SCALE+:SCALE_W]};
  assign load_word[6] = {
    load_entry[J_PARENT_PORT+:SWPORT_W],
    2'd0,
    load_entry[J_PARENT_RANK+:RANK_W],
    load_entry[J_PARENT_TAG+:TAG_W]
  };
  assign load_word[7] = {load_entry[J_QUANTUM+:QUANTUM_W], load_entry[J_GROUP+:GROUP_W]};
  assign load_word[8] = {
    load_tpl[T_TCI+:TCI_W],
    load_tpl[T_TTL+:8],
    load_tpl[T_DSCP+:6],
    load_tpl[T_VLAN],
    load_tpl[T_IPV6]
  };
  assign load_word[9] = load_tpl[T_GRP_MAC+:32];
  assign load_word[10] = {16'd0, load_tpl[T_GRP_MAC+32+:16]};
  assign load_word[11] = load_tpl[T_GRP_IP+96+:32];
  assign load_word[12] = load_tpl[T_GRP_IP+64+:32];
  assign load_word[13] = load_tpl[T_GRP_IP+32+:32];
  assign load_word[14] = load_tpl[T_GRP_IP+:32];
  assign load_word[15] = {16'd0, load_tpl[T_GRP_UDP+:UDP_W]};
  assign load_word[16] = load_tpl[T_PAR_MAC+:32];
  assign load_word[17] = {16'd0, load_tpl[T_PAR_MAC+32+:16]};
  assign load_word[18] = load_tpl[T_PAR_IP+96+:32];
  assign load_word[19] = load_tpl[T_PAR_IP+64+:32];
  assign load_word[20] = load_tpl[T_PAR_IP+32+:32];
  assign load_word[21] = load_tpl[T_PAR_IP+:32];
  assign load_word[22] = {16'd0, load_tpl[T_PAR_UDP+:UDP_W]};

  integer h;

  always @(posedge clk) begin
    if (rst) begin
      for (h = 0; h < SHADOW_REGS; h = h + 1) begin
        shadow_reg[h] <= 32'd0;
      end
    end else begin
      if (load_valid) begin
        for (h = 0; h < SHADOW_REGS; h = h + 1) begin
          shadow_reg[h] <= load_word[h];
        end
      end
      if (wr_here && wr_is_shadow) begin
        shadow_reg[shadow_index] <= ((shadow_reg[shadow_index] & ~wr_mask) | (w_data_reg & wr_mask)) &
            shadow_mask(shadow_index);
      end
    end
  end

  // A base beyond the entry field must not alias a valid one, so it is passed
  // on as an empty range, which the controller refuses as CONFIG.
  wire base_high = shadow_reg[2][SLOT_W];
  reg [JOB_ENTRY_W-1:0] entry_image;
  reg [TPL_W-1:0] tpl_image;

  always @(*) begin
    entry_image = {JOB_ENTRY_W{1'b0}};
    entry_image[J_MEMBERS+:MEMBERS_W] = {shadow_reg[1], shadow_reg[0]};
    entry_image[J_BASE+:SLOT_W] = shadow_reg[2][SLOT_W-1:0];
    entry_image[J_RANGE+:RANGE_W] = base_high ? {RANGE_W{1'b0}} : shadow_reg[2][16+:RANGE_W];
    entry_image[J_IN_TYPE+:TYPE_W] = shadow_reg[3][3:0];
    entry_image[J_OP+:OP_W] = shadow_reg[3][7:4];
    entry_image[J_OUT_TYPE+:TYPE_W] = shadow_reg[3][11:8];
    entry_image[J_COUNT+:COUNT_W] = shadow_reg[3][16+:COUNT_W];
    entry_image[J_OUT_PORT+:PORT_W] = shadow_reg[3][28+:PORT_W];
    entry_image[J_INNER] = shadow_reg[3][31];
    entry_image[J_EPOCH+:EPOCH_W] = shadow_reg[4][15:0];
    entry_image[J_PARENT_EPOCH+:EPOCH_W] = shadow_reg[4][31:16];
    entry_image[J_SCALE+:SCALE_W] = shadow_reg[5][7:0];
    entry_image[J_TIMEOUT+:TIMEOUT_W] = shadow_reg[5][31:16];
    entry_image[J_PARENT_TAG+:TAG_W] = shadow_reg[6][15:0];
    entry_image[J_PARENT_RANK+:RANK_W] = shadow_reg[6][21:16];
    entry_image[J_PARENT_PORT+:SWPORT_W] = shadow_reg[6][31:24];
    entry_image[J_GROUP+:GROUP_W] = shadow_reg[7][15:0];
    entry_image[J_QUANTUM+:QUANTUM_W] = shadow_reg[7][31:16];

    tpl_image = {TPL_W{1'b0}};
    tpl_image[T_IPV6] = shadow_reg[8][0];
    tpl_image[T_VLAN] = shadow_reg[8][1];
    tpl_image[T_DSCP+:6] = shadow_reg[8][7:2];
    tpl_image[T_TTL+:8] = shadow_reg[8][15:8];
    tpl_image[T_TCI+:TCI_W] = shadow_reg[8][31:16];
    tpl_image[T_GRP_MAC+:MAC_W] = {shadow_reg[10][15:0], shadow_reg[9]};
    tpl_image[T_GRP_IP+:IP_W] = {shadow_reg[11], shadow_reg[12], shadow_reg[13], shadow_reg[14]};
    tpl_image[T_GRP_UDP+:UDP_W] = shadow_reg[15][15:0];
    tpl_image[T_PAR_MAC+:MAC_W] = {shadow_reg[17][15:0], shadow_reg[16]};
    tpl_image[T_PAR_IP+:IP_W] = {shadow_reg[18], shadow_reg[19], shadow_reg[20], shadow_reg[21]};
    tpl_image[T_PAR_UDP+:UDP_W] = shadow_reg[22][15:0];
  end

  // COMMANDS
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      cmd_valid_reg <= 1'b0;
      cmd_op_reg <= 3'd0;
      cmd_job_reg <= {JOB_W{1'b0}};
      cmd_status_job_reg <= {JOB_W{1'b0}};
      cmd_status_result_reg <= CMD_OK;
    end else begin
      cmd_valid_reg <= 1'b0;
      if (wr_here && wr_word == A_CMD) begin
        busy_reg <= 1'b1;
        cmd_valid_reg <= 1'b1;
        cmd_op_reg <= w_data_reg[2:0];
        cmd_job_reg <= w_data_reg[16+:JOB_W];
        cmd_status_job_reg <= w_data_reg[16+:JOB_W];
      end else if (cmd_done) begin
        busy_reg <= 1'b0;
        cmd_status_result_reg <= cmd_result;
      end
    end
  end

  assign cmd_valid = cmd_valid_reg;
  assign cmd_op = cmd_op_reg;
  assign cmd_job = cmd_job_reg;
  assign cmd_entry = entry_image;
  assign cmd_tpl = tpl_image;

  // EVENT STAGE
  // Every event is registered once before it is counted.
  reg ev_stat_reg;
  reg [JOB_W-1:0] ev_stat_job_reg;
  reg [STAT_W-1:0] ev_stat_kind_reg;
  reg ev_timeout_reg;
  reg [JOB_W-1:0] ev_timeout_job_reg;
  reg [SLOT_W-1:0] ev_timeout_slot_reg;
  reg [PORTS-1:0] ev_res_reg;
  reg [PORTS*JOB_W-1:0] ev_res_job_reg;
  reg [PORTS-1:0] ev_discard_reg;
  reg [PORTS*JOB_W-1:0] ev_discard_job_reg;
  reg ev_clear_reg;
  reg [JOB_W-1:0] ev_clear_job_reg;
  reg [PORTS-1:0] ev_drop_reg;
  reg [PORTS*DROP_W-1:0] ev_drop_reason_reg;
  reg [2:0] ev_ecc_corrected_reg;
  reg [2:0] ev_ecc_uncorrectable_reg;
  reg ev_reply_drop_reg;
  reg ev_teardown_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_stat_reg <= 1'b0;
      ev_timeout_reg <= 1'b0;
      ev_res_reg <= {PORTS{1'b0}};
      ev_discard_reg <= {PORTS{1'b0}};
      ev_clear_reg <= 1'b0;
      ev_drop_reg <= {PORTS{1'b0}};
      ev_ecc_corrected_reg <= 3'd0;
      ev_ecc_uncorrectable_reg <= 3'd0;
      ev_reply_drop_reg <= 1'b0;
      ev_teardown_reg <= 1'b0;
    end else begin
      ev_stat_reg <= stat_valid;
      ev_timeout_reg <= timeout_valid;
      ev_res_reg <= res_sent_valid;
      ev_discard_reg <= discard_valid;
      ev_clear_reg <= stat_clear_valid;
      ev_drop_reg <= drop_valid;
      ev_ecc_corrected_reg <= ecc_corrected;
      ev_ecc_uncorrectable_reg <= ecc_uncorrectable;
      ev_reply_drop_reg <= reply_drop;
      ev_teardown_reg <= teardown_done;
    end
    ev_stat_job_reg <= stat_job;
    ev_stat_kind_reg <= stat_kind;
    ev_timeout_job_reg <= timeout_job;
    ev_timeout_slot_reg <= timeout_slot;
    ev_res_job_reg <= res_sent_job;
    ev_discard_job_reg <= discard_job;
    ev_clear_job_reg <= stat_clear_job;
    ev_drop_reason_reg <= drop_reason;
  end

  // PER-JOB COUNTERS
  // Counters sit in flops with an adder each, because up to PORTS results of
  // one job can be counted in one cycle and a register read never waits. A
  // clear in the same cycle as an event of that job wins.
  reg [31:0] job_count_reg[0:JOBS*KINDS-1];

  genvar gj;
  genvar gk;
  generate
    for (gj = 0; gj < JOBS; gj = gj + 1) begin : g_job
      reg [INC_W-1:0] res_inc;
      reg [INC_W-1:0] discard_inc;
      integer q;

      always @(*) begin
        res_inc = {INC_W{1'b0}};
        discard_inc = {INC_W{1'b0}};
        for (q = 0; q < PORTS; q = q + 1) begin
          if (ev_res_reg[q] && ev_res_job_reg[q*JOB_W+:JOB_W] == gj) begin
            res_inc = res_inc + 1'b1;
          end
          if (ev_discard_reg[q] && ev_discard_job_reg[q*JOB_W+:JOB_W] == gj) begin
            discard_inc = discard_inc + 1'b1;
          end
        end
      end

      wire stat_hit = ev_stat_reg && (ev_stat_job_reg == gj);
      wire timeout_hit = ev_timeout_reg && (ev_timeout_job_reg == gj);
      wire clear_hit = ev_clear_reg && (ev_clear_job_reg == gj);

      for (gk = 0; gk < KINDS; gk = gk + 1) begin : g_kind
        wire [INC_W-1:0] inc = {{(INC_W - 1) {1'b0}}, stat_hit && (ev_stat_kind_reg == gk)}
            + ((gk == STAT_TIMEOUTS) ? {{(INC_W - 1) {1'b0}}, timeout_hit} : {INC_W{1'b0}})
            + ((gk == STAT_RESULTS) ? res_inc : {INC_W{1'b0}})
            + ((gk == STAT_DISCARDS) ? discard_inc : {INC_W{1'b0}});

        always @(posedge clk) begin
          if (rst || clear_hit) begin
            job_count_reg[gj*KINDS+gk] <= 32'd0;
          end else begin
            job_count_reg[gj*KINDS+gk] <= job_count_reg[gj*KINDS+gk] + {{(32 - INC_W) {1'b0}}, inc};
          end
        end
      end
    end
  endgenerate

  // PER-PORT COUNTERS
  reg [31:0] drop_count_reg[0:PORTS*16-1];
  reg [LEVEL_W-1:0] peak_reg[0:PORTS-1];

  genvar gp;
  genvar gr;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
      wire [LEVEL_W-1:0] level = pay_level[gp*LEVEL_W+:LEVEL_W];
      wire peak_write = wr_here && (wr_word == A_PORT_BASE + 16'h40 * gp + {10'd0, PEAK_OFFSET});

      always @(posedge clk) begin
        if (rst) begin
          peak_reg[gp] <= {LEVEL_W{1'b0}};
        end else if (peak_write) begin
          peak_reg[gp] <= level;
        end else if (level > peak_reg[gp]) begin
          peak_reg[gp] <= level;
        end
      end

      for (gr = 1; gr < DROP_REASONS; gr = gr + 1) begin : g_reason
        always @(posedge clk) begin
          if (rst) begin
            drop_count_reg[gp*16+gr] <= 32'd0;
          end else if (ev_drop_reg[gp] && ev_drop_reason_reg[gp*DROP_W+:DROP_W] == gr) begin
            drop_count_reg[gp*16+gr] <= drop_count_reg[gp*16+gr] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // GLOBAL COUNTERS
  reg [31:0] ecc_corrected_count_reg;
  reg [31:0] ecc_uncorrectable_count_reg;
  reg [31:0] reply_drops_reg;
  reg [31:0] timeout_lost_reg;

  // TIMEOUT EVENT QUEUE
  // A push that meets a full queue is lost even when a pop lands in the same
  // cycle.
  wire queue_ready;
  wire queue_valid;
  wire [EVENT_W-1:0] queue_head;
  wire queue_pop = wr_here && (wr_word == A_TIMEOUT_POP);
  wire [QUEUE_COUNT_W-1:0] queue_count;

  bbk_fifo #(
      .WIDTH  (EVENT_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_timeout_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(ev_timeout_reg),
      .s_ready(queue_ready),
      .s_data ({ev_timeout_job_reg, ev_timeout_slot_reg}),
      .m_valid(queue_valid),
      .m_ready(queue_pop && queue_count != {QUEUE_COUNT_W{1'b0}}),
      .m_data (queue_head),
      .count  (queue_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      ecc_corrected_count_reg <= 32'd0;
      ecc_uncorrectable_count_reg <= 32'd0;
      reply_drops_reg <= 32'd0;
      timeout_lost_reg <= 32'd0;
    end else begin
      ecc_corrected_count_reg <= ecc_corrected_count_reg + {29'd0, ev_ecc_corrected_reg};
      ecc_uncorrectable_count_reg <= ecc_uncorrectable_count_reg + {29'd0, ev_ecc_uncorrectable_reg};
      reply_drops_reg <= reply_drops_reg + {31'd0, ev_reply_drop_reg};
      timeout_lost_reg <= timeout_lost_reg + {31'd0, ev_timeout_reg && !queue_ready};
    end
  end

  // INTERRUPTS
  wire [INT_W-1:0] int_events;
  assign int_events[INT_TIMEOUT] = ev_timeout_reg;
  assign int_events[INT_ECC_CORRECTED] = (ev_ecc_corrected_reg != 3'd0);
  assign int_events[INT_ECC_UNCORRECTABLE] = (ev_ecc_uncorrectable_reg != 3'd0);
  assign int_events[INT_TEARDOWN_DONE] = ev_teardown_reg;
  assign int_events[INT_CMD_DONE] = cmd_done;
  assign int_events[INT_REPLY_DROP] = ev_reply_drop_reg;
  wire [INT_W-1:0] int_clear = (wr_here && wr_word == A_INT_STATUS) ? merged : {INT_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      int_status_reg <= {INT_W{1'b0}};
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | int_events;
    end
  end

  assign irq = !rst && |(int_status_reg & int_enable_reg);

  // READ CHANNEL
  reg ar_held_reg;
  reg [15:2] ar_addr_reg;
  reg r_valid_reg;
  reg [31:0] r_data_reg;
  reg [1:0] r_resp_reg;
  reg [31:0] rd_value;

  wire [15:0] rd_word = {ar_addr_reg, 2'b00};
  wire [63:0] live_wide = {{(64 - JOBS) {1'b0}}, job_live};
  wire [63:0] down_wide = {{(64 - JOBS) {1'b0}}, job_down};
  wire [JOB_W-1:0] rd_job = rd_word[6+:JOB_W];
  wire [2:0] rd_kind = rd_word[4:2];
  wire [1:0] rd_port = rd_word[7:6];
  wire [3:0] rd_reason = rd_word[5:2];

  always @(*) begin
    rd_value = 32'd0;
    if (rd_word >= A_JOB_BASE) begin
      rd_value = job_count_reg[{rd_job, rd_kind}];
    end else if (rd_word >= A_PORT_BASE) begin
      if (rd_word[5:0] == PEAK_OFFSET) begin
        rd_value = {{(32 - LEVEL_W) {1'b0}}, peak_reg[rd_port]};
      end else if (rd_reason >= 4'd1 && rd_reason <= 4'd10) begin
        rd_value = drop_count_reg[{rd_port, rd_reason}];
      end
    end else if (rd_word >= A_SHADOW) begin
      rd_value = shadow_reg[rd_word[6:2]];
    end else begin
      case (rd_word)
        A_ID: rd_value = ID_VALUE;
        A_PARAMS: rd_value = {4'd0, SLOTS[11:0], LANES[7:0], BANKS[3:0], PORTS[3:0]};
        A_CTRL: rd_value = {31'd0, enable_reg};
        A_UDP_PORT: rd_value = {16'd0, udp_port_reg};
        A_MAC_LO: rd_value = mac_lo_reg;
        A_MAC_HI: rd_value = {16'd0, mac_hi_reg};
        A_IPV4: rd_value = ipv4_reg;
        A_IPV6_0: rd_value = ipv6_reg[0];
        A_IPV6_1: rd_value = ipv6_reg[1];
        A_IPV6_2: rd_value = ipv6_reg[2];
        A_IPV6_3: rd_value = ipv6_reg[3];
        A_INT_STATUS: rd_value = {26'd0, int_status_reg};
        A_INT_ENABLE: rd_value = {26'd0, int_enable_reg};
        A_CMD_STATUS: begin
          rd_value = {busy_reg || cmd_busy, 9'd0, cmd_status_job_reg, 13'd0, cmd_status_result_reg};
        end
        A_JOB_LIVE_LO: rd_value = live_wide[31:0];
        A_JOB_LIVE_HI: rd_value = live_wide[63:32];
        A_JOB_DOWN_LO: rd_value = down_wide[31:0];
        A_JOB_DOWN_HI: rd_value = down_wide[63:32];
        A_ECC_CORRECTED: rd_value = ecc_corrected_count_reg;
        A_ECC_UNCORRECTABLE: rd_value = ecc_uncorrectable_count_reg;
        A_REPLY_DROPS: rd_value = reply_drops_reg;
        A_TIMEOUT_EVENT: begin
          if (queue_valid) begin
            rd_value = {1'b1, 9'd0, queue_head[SLOT_W+:JOB_W], 6'd0, queue_head[SLOT_W-1:0]};
          end
        end
        A_TIMEOUT_LOST: rd_value = timeout_lost_reg;
        default: rd_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ar_held_reg <= 1'b0;
      ar_addr_reg <= 14'd0;
      r_valid_reg <= 1'b0;
      r_data_reg  <= 32'd0;
      r_resp_reg  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_reg <= 1'b1;
        ar_addr_reg <= s_axil_araddr[15:2];
      end
      if (ar_held_reg) begin
        ar_held_reg <= 1'b0;
        r_valid_reg <= 1'b1;
        r_data_reg  <= mapped(ar_addr_reg) ? rd_value : 32'd0;
        r_resp_reg  <= mapped(ar_addr_reg) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  assign s_axil_arready = !rst && !ar_held_reg && !r_valid_reg;
  assign s_axil_rvalid = !rst && r_valid_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = r_resp_reg;

  // CONFIGURATION
  assign cfg_enable = enable_reg;
  assign cfg_udp_port = udp_port_reg;
  assign cfg_mac = {mac_hi_reg, mac_lo_reg};
  assign cfg_ipv4 = ipv4_reg;
  assign cfg_ipv6 = {ipv6_reg[0], ipv6_reg[1], ipv6_reg[2], ipv6_reg[3]};

endmodule
