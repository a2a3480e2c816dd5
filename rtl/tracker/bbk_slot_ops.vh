// Operations in the tracker pipeline, included inside the tracker's module bodies.

localparam OPK_W = 2;
localparam [OPK_W-1:0] OPK_NONE = 2'd0;  // an idle slot, which the aging scan takes
localparam [OPK_W-1:0] OPK_DESC = 2'd1;
localparam [OPK_W-1:0] OPK_CLOSE = 2'd2;
