// Register file: global registers, shadow entry, commands, interrupt and global counters.
module bbk_csr_regs #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    clk,
    rst,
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
    cmd_done_next,
    cmd_result,
    load_valid,
    load_entry,
    load_tpl,
    teardown_done,
    pay_level,
    timeout_valid,
    timeout_job,
    timeout_slot,
    ecc_corrected,
    ecc_uncorrectable,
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
  localparam LEVEL_W = 7;
  localparam PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_COUNT_W = 5;
  localparam EVENT_W = JOB_W + SLOT_W;

  input wire clk;
  input wire rst;
  input wire wr_fire;
  input wire [15:2] wr_index;
  input wire [31:0] wr_data;
  input wire [31:0] wr_mask;
  output wire wr_ok;
  input wire wr_next_fire;
  input wire [15:2] wr_next_index;
  input wire [31:0] wr_next_data;
  input wire [31:0] wr_next_mask;
  input wire [15:2] rd_index;
  output wire rd_ok;
  output wire rd_counter;
  output reg [31:0] rd_value;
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
  input wire cmd_done_next;
  input wire [2:0] cmd_result;
  input wire load_valid;
  input wire [JOB_ENTRY_W-1:0] load_entry;
  input wire [TPL_W-1:0] load_tpl;
  input wire teardown_done;
  input wire [PORTS*LEVEL_W-1:0] pay_level;
  input wire timeout_valid;
  input wire [JOB_W-1:0] timeout_job;
  input wire [SLOT_W-1:0] timeout_slot;
  input wire [2:0] ecc_corrected;
  input wire [2:0] ecc_uncorrectable;
  input wire reply_drop;
  input wire [JOBS-1:0] job_live;
  input wire [JOBS-1:0] job_down;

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

  // ADDRESS DECODE
  reg busy_reg;

  wire [15:0] wr_word = {wr_index, 2'b00};
  wire [15:0] rd_word = {rd_index, 2'b00};
  wire cmd_refused = (busy_reg || cmd_busy);
  wire wr_here = wr_fire;

  assign wr_ok = mapped(wr_index) && !(wr_word == A_CMD && cmd_refused);
  assign rd_ok = mapped(rd_index);
  assign rd_counter = (rd_word >= A_PORT_BASE) && (rd_word[5:0] != PEAK_OFFSET);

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

  wire [INT_W-1:0] merged = wr_data[INT_W-1:0] & wr_mask[INT_W-1:0];
  wire [INT_W-1:0] int_enable_next = (wr_here && wr_word == A_INT_ENABLE) ?
      ((int_enable_reg & ~wr_mask[INT_W-1:0]) | merged) : int_enable_reg;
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
        A_CTRL: enable_reg <= (enable_reg & !wr_mask[0]) | (wr_data[0] & wr_mask[0]);
        A_UDP_PORT:
        udp_port_reg <= ((udp_port_reg & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0]));
        A_MAC_LO: mac_lo_reg <= ((mac_lo_reg & ~wr_mask) | (wr_data & wr_mask));
        A_MAC_HI: mac_hi_reg <= ((mac_hi_reg & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0]));
        A_IPV4: ipv4_reg <= ((ipv4_reg & ~wr_mask) | (wr_data & wr_mask));
        A_IPV6_0: ipv6_reg[0] <= ((ipv6_reg[0] & ~wr_mask) | (wr_data & wr_mask));
        A_IPV6_1: ipv6_reg[1] <= ((ipv6_reg[1] & ~wr_mask) | (wr_data & wr_mask));
        A_IPV6_2: ipv6_reg[2] <= ((ipv6_reg[2] & ~wr_mask) | (wr_data & wr_mask));
        A_IPV6_3: ipv6_reg[3] <= ((ipv6_reg[3] & ~wr_mask) | (wr_data & wr_mask));
        A_INT_ENABLE: int_enable_reg <= int_enable_next;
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
        shadow_reg[shadow_index] <= ((shadow_reg[shadow_index] & ~wr_mask) | (wr_data & wr_mask)) &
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
        cmd_op_reg <= wr_data[2:0];
        cmd_job_reg <= wr_data[16+:JOB_W];
        cmd_status_job_reg <= wr_data[16+:JOB_W];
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
  reg ev_timeout_reg;
  reg [JOB_W-1:0] ev_timeout_job_reg;
  reg [SLOT_W-1:0] ev_timeout_slot_reg;
  reg [2:0] ev_ecc_corrected_reg;
  reg [2:0] ev_ecc_uncorrectable_reg;
  reg ev_reply_drop_reg;
  reg ev_teardown_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_timeout_reg <= 1'b0;
      ev_ecc_corrected_reg <= 3'd0;
      ev_ecc_uncorrectable_reg <= 3'd0;
      ev_reply_drop_reg <= 1'b0;
      ev_teardown_reg <= 1'b0;
    end else begin
      ev_timeout_reg <= timeout_valid;
      ev_ecc_corrected_reg <= ecc_corrected;
      ev_ecc_uncorrectable_reg <= ecc_uncorrectable;
      ev_reply_drop_reg <= reply_drop;
      ev_teardown_reg <= teardown_done;
    end
    ev_timeout_job_reg  <= timeout_job;
    ev_timeout_slot_reg <= timeout_slot;
  end

  // PAYLOAD PEAKS
  reg [LEVEL_W-1:0] peak_reg[0:PORTS-1];

  genvar gp;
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
  wire [INT_W-1:0] int_status_next = (int_status_reg & ~int_clear) | int_events;

  always @(posedge clk) begin
    if (rst) begin
      int_status_reg <= {INT_W{1'b0}};
    end else begin
      int_status_reg <= int_status_next;
    end
  end

  // INTERRUPT LINE
  // irq changes in the cycle in which a write or an event changes the causes or
  // the enables, because a read accepted then already returns the change. Its
  // register is therefore loaded a cycle ahead, from the next write and events.
  wire [15:0] ahead_word = {wr_next_index, 2'b00};
  wire [INT_W-1:0] ahead_merged = wr_next_data[INT_W-1:0] & wr_next_mask[INT_W-1:0];
  wire [INT_W-1:0] ahead_clear = (wr_next_fire && ahead_word == A_INT_STATUS) ? ahead_merged : {INT_W{1'b0}};
  wire [INT_W-1:0] ahead_enable = (wr_next_fire && ahead_word == A_INT_ENABLE) ?
      ((int_enable_next & ~wr_next_mask[INT_W-1:0]) | ahead_merged) : int_enable_next;
  wire [INT_W-1:0] ahead_events;
  assign ahead_events[INT_TIMEOUT] = timeout_valid;
  assign ahead_events[INT_ECC_CORRECTED] = (ecc_corrected != 3'd0);
  assign ahead_events[INT_ECC_UNCORRECTABLE] = (ecc_uncorrectable != 3'd0);
  assign ahead_events[INT_TEARDOWN_DONE] = teardown_done;
  assign ahead_events[INT_CMD_DONE] = cmd_done_next;
  assign ahead_events[INT_REPLY_DROP] = reply_drop;
  wire [INT_W-1:0] ahead_status = (int_status_next & ~ahead_clear) | ahead_events;
  wire unused_ahead_bits = &{1'b0, wr_next_data[31:INT_W], wr_next_mask[31:INT_W]};
  reg irq_reg;

  always @(posedge clk) begin
    if (rst) begin
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= |(ahead_status & ahead_enable);
    end
  end

  assign irq = !rst && irq_reg;

  // REGISTER READ
  // Counters are read through the counter unit, so only flops are muxed here.
  wire [63:0] live_wide = {{(64 - JOBS) {1'b0}}, job_live};
  wire [63:0] down_wide = {{(64 - JOBS) {1'b0}}, job_down};
  wire [1:0] rd_port = rd_word[7:6];
  wire rd_port_ok = ({30'd0, rd_port} < PORTS);
  wire [PORT_INDEX_W-1:0] rd_peak = rd_port[PORT_INDEX_W-1:0];

  always @(*) begin
    rd_value = 32'd0;
    if (rd_word >= A_PORT_BASE) begin
      rd_value = rd_port_ok ? {{(32 - LEVEL_W) {1'b0}}, peak_reg[rd_peak]} : 32'd0;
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


  // CONFIGURATION
  assign cfg_enable = enable_reg;
  assign cfg_udp_port = udp_port_reg;
  assign cfg_mac = {mac_hi_reg, mac_lo_reg};
  assign cfg_ipv4 = ipv4_reg;
  assign cfg_ipv6 = {ipv6_reg[0], ipv6_reg[1], ipv6_reg[2], ipv6_reg[3]};

endmodule
