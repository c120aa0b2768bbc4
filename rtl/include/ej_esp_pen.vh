// slots of the pencil working registers, operand groups and passes
localparam SLOT_W = 6;
localparam [SLOT_W-1:0] SLOT_Y = 6'd16;
localparam [SLOT_W-1:0] SLOT_B = 6'd32;
localparam [SLOT_W-1:0] SLOT_ZERO = 6'd63;

localparam PEN_GROUP_W = 3;
localparam [PEN_GROUP_W-1:0] G_CMUL = 3'd0;
localparam [PEN_GROUP_W-1:0] G_NROW = 3'd1;
localparam [PEN_GROUP_W-1:0] G_MINOR = 3'd2;
localparam [PEN_GROUP_W-1:0] G_DET = 3'd3;
localparam [PEN_GROUP_W-1:0] G_COF = 3'd4;
localparam [PEN_GROUP_W-1:0] G_COPY = 3'd5;
localparam [PEN_GROUP_W-1:0] G_SCALE = 3'd6;

localparam PEN_PASS_W = 2;
localparam [PEN_PASS_W-1:0] P_PICK = 2'd0;
localparam [PEN_PASS_W-1:0] P_COF = 2'd1;
localparam [PEN_PASS_W-1:0] P_N = 2'd2;
