// Compares of a frame with a slot state, included inside the tracker's module bodies.

localparam M_OWN = 0;  // the slot's job is the frame's
localparam M_ACC_EPOCH = M_OWN + 1;
localparam M_ACC_SEQ = M_ACC_EPOCH + 1;
localparam M_ACC_NEWER = M_ACC_SEQ + 1;  // the frame's sequence is newer than the accumulating round's
localparam M_HELD_EPOCH = M_ACC_NEWER + 1;
localparam M_HELD_SEQ = M_HELD_EPOCH + 1;
localparam M_HELD_OLDER = M_HELD_SEQ + 1;  // the held round's sequence is newer than the frame's
localparam M_HELD_COUNT = M_HELD_OLDER + 1;  // the frame's count is the held round's COUNT
localparam MATCH_W = M_HELD_COUNT + 1;
