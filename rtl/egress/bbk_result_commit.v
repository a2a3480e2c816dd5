// Frame allocation and commit stage of one result port: oldest complete frame first.
module bbk_result_commit #(
    parameter FRAMES  = 16,
    parameter FRAME_W = 4
) (
    clk,
    rst,
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cfg_udp_port,
    take,
    take_frame,
    taken_frames,
    used,
    complete,
    open_frames,
    record_valid,
    record_frame,
    record_data,
    c1_valid,
    c1_frame,
    c1_failed,
    c1_kind,
    c1_job,
    c1_epoch,
    c1_payload_sum,
    c1_line_sum,
    c1_error,
    c1_sat,
    c2_valid,
    c2_failed,
    c2_frame,
    c2_kind,
    c2_job,
    commit_valid,
    commit_frame,
    commit_header,
    commit_hlen,
    commit_bytes,
    commit_tuser,
    release_valid,
    release_frame
);

  `include "bbk_defs.vh"

  localparam HDR_BYTES = 90;
  localparam HDR_W = HDR_BYTES * 8;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;

  `include "bbk_result_record.vh"
  `include "bbk_result_fold.vh"
  localparam COUNT_F_W = FRAME_W + 1;

  input wire clk;
  input wire rst;
  input wire [MAC_W-1:0] cfg_mac;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;
  input wire take;
  output reg [FRAME_W-1:0] take_frame;
  output wire [FRAMES-1:0] taken_frames;  // the frame taken in the last cycle
  output reg [COUNT_F_W-1:0] used;  // taken and not yet released
  input wire [FRAMES-1:0] complete;  // every part but the header record
  output wire [FRAMES-1:0] open_frames;  // taken and not yet picked for commit
  input wire record_valid;
  input wire [FRAME_W-1:0] record_frame;
  input wire [REC_W-1:0] record_data;
  output reg c1_valid;
  output reg [FRAME_W-1:0] c1_frame;
  input wire c1_failed;
  input wire [KIND_W-1:0] c1_kind;
  input wire [JOB_W-1:0] c1_job;
  input wire [EPOCH_W-1:0] c1_epoch;
  input wire [31:0] c1_payload_sum;
  input wire [23:0] c1_line_sum;  // a last line sum not yet in c1_payload_sum
  input wire c1_error;
  input wire c1_sat;
  output reg c2_valid;
  output reg c2_failed;
  output reg [FRAME_W-1:0] c2_frame;
  output reg [KIND_W-1:0] c2_kind;
  output reg [JOB_W-1:0] c2_job;
  output wire commit_valid;
  output wire [FRAME_W-1:0] commit_frame;
  output wire [HDR_W-1:0] commit_header;
  output wire [HLEN_W-1:0] commit_hlen;
  output wire [BYTES_W-1:0] commit_bytes;
  output wire [TUSER_W-1:0] commit_tuser;
  input wire release_valid;
  input wire [FRAME_W-1:0] release_frame;

  integer free_index;
  integer free_frame;
  integer age_row;
  integer age_column;
  integer pick_row;
  integer pick_column;
  integer open_frame;

  // TAKEN LAST CYCLE
  // The take arrives late in its cycle and drives only this register and the
  // used count here. The free bits, the open bits, the age matrix and the
  // header ready bits of the taken frame are written a cycle on from it.
  reg [FRAMES-1:0] taken_reg;

  always @(posedge clk) begin
    if (rst) begin
      taken_reg <= {FRAMES{1'b0}};
    end else begin
      taken_reg <= {{(FRAMES - 1) {1'b0}}, take} << take_frame;
    end
  end

  assign taken_frames = taken_reg;

  // FREE FRAMES
  // A frame is free again once the buffer has read its last beat, or when it
  // failed its check at the commit stage. The lowest free frame is taken next,
  // passing over the one taken in the last cycle.
  reg [FRAMES-1:0] free_reg;
  wire fail_release = c2_valid & c2_failed;
  wire [FRAMES-1:0] free = free_reg & ~taken_reg;

  always @(*) begin
    take_frame = {FRAME_W{1'b0}};
    for (free_index = FRAMES - 1; free_index >= 0; free_index = free_index - 1) begin
      if (free[free_index]) begin
        take_frame = free_index[FRAME_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_reg <= {FRAMES{1'b1}};
      used <= {COUNT_F_W{1'b0}};
    end else begin
      for (free_frame = 0; free_frame < FRAMES; free_frame = free_frame + 1) begin
        if ((release_valid && (release_frame == free_frame[FRAME_W-1:0])) ||
            (fail_release && (c2_frame == free_frame[FRAME_W-1:0]))) begin
          free_reg[free_frame] <= 1'b1;
        end else if (taken_reg[free_frame]) begin
          free_reg[free_frame] <= 1'b0;
        end
      end
      used <= used + {{(COUNT_F_W - 1) {1'b0}}, take} - {{(COUNT_F_W - 1) {1'b0}}, release_valid} -
          {{(COUNT_F_W - 1) {1'b0}}, fail_release};
    end
  end

  // AGE ORDER
  // older_reg[FRAMES * i + j] is set when frame i was taken before frame j.
  // A frame is never ready in the cycle after its take, because its epoch is
  // not ready before its parameters, so the pick cannot tell that its row and
  // its header ready bit are still old.
  reg [FRAMES*FRAMES-1:0] older_reg;

  always @(posedge clk) begin
    if (rst) begin
      older_reg <= {(FRAMES * FRAMES) {1'b0}};
    end else begin
      for (age_row = 0; age_row < FRAMES; age_row = age_row + 1) begin
        for (age_column = 0; age_column < FRAMES; age_column = age_column + 1) begin
          if (taken_reg[age_row]) begin
            older_reg[FRAMES*age_row+age_column] <= 1'b0;
          end else if (taken_reg[age_column]) begin
            older_reg[FRAMES*age_row+age_column] <= 1'b1;
          end
        end
      end
    end
  end

  // PICK
  // The oldest open frame that is complete goes next. A header record written
  // in this cycle counts as ready, and c1 takes it from the write port, because
  // the RAM returns the old word for a read in the cycle of the write.
  wire [ FRAMES-1:0] record_now = {{(FRAMES - 1) {1'b0}}, record_valid} << record_frame;
  reg  [ FRAMES-1:0] hdr_ready_reg;
  reg  [ FRAMES-1:0] open_reg;
  wire [ FRAMES-1:0] ready = open_frames & complete & (hdr_ready_reg | record_now);
  reg  [ FRAMES-1:0] pick_onehot;
  reg  [FRAME_W-1:0] pick_frame;
  reg  [ FRAMES-1:0] elder;

  always @(*) begin
    pick_frame = {FRAME_W{1'b0}};
    for (pick_row = 0; pick_row < FRAMES; pick_row = pick_row + 1) begin
      for (pick_column = 0; pick_column < FRAMES; pick_column = pick_column + 1) begin
        elder[pick_column] = older_reg[FRAMES*pick_column+pick_row];
      end
      pick_onehot[pick_row] = ready[pick_row] & ~(|(ready & elder));
      if (pick_onehot[pick_row]) begin
        pick_frame = pick_frame | pick_row[FRAME_W-1:0];
      end
    end
  end

  wire pick = |ready;

  assign open_frames = open_reg | taken_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= {FRAMES{1'b0}};
      hdr_ready_reg <= {FRAMES{1'b0}};
    end else begin
      for (open_frame = 0; open_frame < FRAMES; open_frame = open_frame + 1) begin
        if (taken_reg[open_frame]) begin
          open_reg[open_frame] <= 1'b1;
        end else if (pick_onehot[open_frame]) begin
          open_reg[open_frame] <= 1'b0;
        end
        if (taken_reg[open_frame]) begin
          hdr_ready_reg[open_frame] <= 1'b0;
        end else if (record_now[open_frame]) begin
          hdr_ready_reg[open_frame] <= 1'b1;
        end
      end
    end
  end

  // HEADER RECORDS
  wire [REC_W-1:0] record_rd;
  reg forward_reg;
  reg [REC_W-1:0] forward_record_reg;

  bbk_ram_1r1w #(
      .WIDTH (REC_W),
      .DEPTH (FRAMES),
      .ADDR_W(FRAME_W)
  ) u_record_ram (
      .clk    (clk),
      .wr_en  (record_valid),
      .wr_addr(record_frame),
      .wr_data(record_data),
      .rd_en  (pick),
      .rd_addr(pick_frame),
      .rd_data(record_rd)
  );

  always @(posedge clk) begin
    forward_reg <= record_valid & (record_frame == pick_frame);
    if (record_valid) begin
      forward_record_reg <= record_data;
    end
  end

  // COMMIT STAGE 1
  wire [REC_W-1:0] c1_record = forward_reg ? forward_record_reg : record_rd;
  reg [7:0] c2_flags_reg;
  reg [EPOCH_W-1:0] c2_epoch_reg;
  reg [REC_W-1:0] c2_record_reg;
  reg [31:0] total_reg;

  always @(posedge clk) begin
    if (rst) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c1_valid <= pick;
      c2_valid <= c1_valid;
    end
  end

  always @(posedge clk) begin
    c1_frame <= pick_frame;
    c2_failed <= c1_failed;
    c2_frame <= c1_frame;
    c2_kind <= c1_kind;
    c2_job <= c1_job;
    c2_flags_reg <= c1_record[H_FLAGS+:8] | {4'd0, c1_sat, c1_error, 2'b00};
    c2_record_reg <= c1_record;
    c2_epoch_reg <= c1_epoch;
    total_reg <= c1_payload_sum + {8'd0, c1_line_sum} + {11'd0, c1_record[H_SUM+:21]} +
        {16'd0, c1_epoch} + {28'd0, c1_sat, c1_error, 2'b00};
  end

  // COMMIT STAGE 2
  // The fold, the header mux and the buffer's header RAM input form one of the
  // longer paths of the port.
  wire [15:0] udp_fold = ~fold16(total_reg);
  wire [15:0] udp_csum = (udp_fold == 16'd0) ? 16'hFFFF : udp_fold;

  bbk_result_header u_header (
      .cfg_mac     (cfg_mac),
      .cfg_ipv4    (cfg_ipv4),
      .cfg_ipv6    (cfg_ipv6),
      .cfg_udp_port(cfg_udp_port),
      .ipv6        (c2_record_reg[H_IPV6]),
      .vlan        (c2_record_reg[H_VLAN]),
      .tci         (c2_record_reg[H_TCI+:TCI_W]),
      .dscp        (c2_record_reg[H_DSCP+:6]),
      .ttl         (c2_record_reg[H_TTL+:8]),
      .dst_mac     (c2_record_reg[H_MAC+:MAC_W]),
      .dst_ip      (c2_record_reg[H_IP+:IP_W]),
      .dst_udp     (c2_record_reg[H_UDP+:UDP_W]),
      .udp_len     (c2_record_reg[H_UDP_LEN+:16]),
      .ip4_csum    (c2_record_reg[H_IP4_CSUM+:16]),
      .udp_csum    (udp_csum),
      .flags       (c2_flags_reg),
      .tag         (c2_record_reg[H_TAG+:TAG_W]),
      .epoch       (c2_epoch_reg),
      .rank        (c2_record_reg[H_RANK+:8]),
      .type_op     (c2_record_reg[H_TYPE_OP+:8]),
      .seq         (c2_record_reg[H_SEQ+:SEQ_W]),
      .count       (c2_record_reg[H_COUNT+:COUNT_W]),
      .reason      (c2_record_reg[H_REASON+:NACK_W]),
      .header      (commit_header)
  );

  assign commit_valid = c2_valid & ~c2_failed;
  assign commit_frame = c2_frame;
  assign commit_hlen  = c2_record_reg[H_HLEN+:HLEN_W];
  assign commit_bytes = c2_record_reg[H_BYTES+:BYTES_W];
  assign commit_tuser = c2_record_reg[H_TUSER+:TUSER_W];

endmodule
