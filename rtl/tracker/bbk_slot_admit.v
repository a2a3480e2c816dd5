// Tracker admission: the stage 0 record and the check arbitration.
module bbk_slot_admit #(
    parameter PORTS = 4
) (
    clk,
    rst,
    s_desc_valid,
    s_desc_ready,
    s_desc_data,
    s_desc_port,
    s_close_valid,
    s_close_ready,
    s_close_window,
    chk_valid,
    chk_ready,
    chk_slot,
    chk_job,
    chk_epoch,
    chk_seq,
    credit_ok,
    accept_desc,
    accept_close,
    in_kind,
    in_port,
    in_desc,
    check_take,
    check_port,
    check_slot,
    check_job,
    check_epoch,
    check_seq
);

  `include "bbk_defs.vh"
  `include "bbk_slot_ops.vh"

  localparam [PORT_W-1:0] LAST_PORT = PORTS[PORT_W-1:0] - 1'b1;

  input wire clk;
  input wire rst;
  input wire s_desc_valid;
  output wire s_desc_ready;
  input wire [DESC_W-1:0] s_desc_data;
  input wire [PORT_W-1:0] s_desc_port;
  input wire s_close_valid;
  output wire s_close_ready;
  input wire [WINDOW_W-1:0] s_close_window;
  input wire [PORTS-1:0] chk_valid;
  output wire [PORTS-1:0] chk_ready;
  input wire [PORTS*SLOT_W-1:0] chk_slot;
  input wire [PORTS*JOB_W-1:0] chk_job;
  input wire [PORTS*EPOCH_W-1:0] chk_epoch;
  input wire [PORTS*SEQ_W-1:0] chk_seq;
  input wire credit_ok;  // the output queue has room for one more
  output wire accept_desc;
  output wire accept_close;
  output reg [OPK_W-1:0] in_kind;
  output reg [PORT_W-1:0] in_port;
  output reg [DESC_W-1:0] in_desc;
  output wire check_take;
  output wire [PORT_W-1:0] check_port;
  output wire [SLOT_W-1:0] check_slot;
  output wire [JOB_W-1:0] check_job;
  output wire [EPOCH_W-1:0] check_epoch;
  output wire [SEQ_W-1:0] check_seq;

  integer request;

  // CHECK ARBITRATION
  // Round robin: the lowest requesting port at or above the pointer, else the
  // lowest requesting port.
  reg [PORT_W-1:0] chk_pointer_reg;
  reg [PORTS-1:0] chk_grant;
  reg [PORT_W-1:0] chk_grant_port;
  reg [PORT_W-1:0] chk_upper_port;
  reg chk_found;
  reg chk_upper_found;

  always @* begin
    chk_grant = {PORTS{1'b0}};
    chk_grant_port = {PORT_W{1'b0}};
    chk_upper_port = {PORT_W{1'b0}};
    chk_found = 1'b0;
    chk_upper_found = 1'b0;
    for (request = PORTS - 1; request >= 0; request = request - 1) begin
      if (chk_valid[request]) begin
        chk_found = 1'b1;
        chk_grant_port = request[PORT_W-1:0];
        if (request[PORT_W:0] >= {1'b0, chk_pointer_reg}) begin
          chk_upper_found = 1'b1;
          chk_upper_port  = request[PORT_W-1:0];
        end
      end
    end
    if (chk_upper_found) begin
      chk_grant_port = chk_upper_port;
    end
    for (request = 0; request < PORTS; request = request + 1) begin
      chk_grant[request] = chk_found && (chk_grant_port == request[PORT_W-1:0]);
    end
  end

  // Checks have a read path of their own, so they take no admission cycle.
  wire accept_check = ~rst & chk_found;
  wire admit_open = ~rst & credit_ok;
  assign chk_ready = rst ? {PORTS{1'b0}} : chk_grant;
  assign s_desc_ready = admit_open;
  assign s_close_ready = admit_open;
  assign accept_desc = s_desc_valid & s_desc_ready;
  assign accept_close = s_close_valid & s_close_ready;

  always @(posedge clk) begin
    if (rst) begin
      chk_pointer_reg <= {PORT_W{1'b0}};
    end else begin
      if (accept_check) begin
        chk_pointer_reg <= (chk_grant_port == LAST_PORT) ? {PORT_W{1'b0}} : chk_grant_port + 1'b1;
      end
    end
  end

  // STAGE 0 RECORD
  always @* begin
    in_kind = OPK_NONE;
    in_port = s_desc_port;
    in_desc = s_desc_data;
    if (accept_desc) begin
      in_kind = OPK_DESC;
    end else if (accept_close) begin
      in_kind = OPK_CLOSE;
      in_desc = {DESC_W{1'b0}};
      in_desc[D_WINDOW+:WINDOW_W] = s_close_window;
    end
  end

  // CHECK REQUEST
  assign check_take = accept_check;
  assign check_port = chk_grant_port;
  assign check_slot = chk_slot[chk_grant_port*SLOT_W+:SLOT_W];
  assign check_job = chk_job[chk_grant_port*JOB_W+:JOB_W];
  assign check_epoch = chk_epoch[chk_grant_port*EPOCH_W+:EPOCH_W];
  assign check_seq = chk_seq[chk_grant_port*SEQ_W+:SEQ_W];

endmodule
