// Slot state word of the tracker, included inside the tracker's module bodies.

// ACCUMULATING ROUND
localparam S_JOB = 0;
localparam S_A_EPOCH = S_JOB + JOB_W;
localparam S_A_SEQ = S_A_EPOCH + EPOCH_W;
localparam S_A_BITMAP = S_A_SEQ + SEQ_W;
localparam S_A_COUNT = S_A_BITMAP + MEMBERS_W;
localparam S_A_COPY = S_A_COUNT + NMEMBERS_W;
localparam S_A_OPEN = S_A_COPY + COPY_W;
localparam S_A_START = S_A_OPEN + 1;  // time unit of the first member
localparam S_A_REPORTED = S_A_START + UNIT_W;

// HELD ROUND
localparam S_H_FORMAT = S_A_REPORTED + 1;  // format of the job in the round's epoch (FMT_* layout)
localparam S_H_EPOCH = S_H_FORMAT + FORMAT_W;
localparam S_H_SEQ = S_H_EPOCH + EPOCH_W;
localparam S_H_COPY = S_H_SEQ + SEQ_W;
localparam S_H_STATE = S_H_COPY + COPY_W;
localparam SLOT_STATE_W = S_H_STATE + 2;

