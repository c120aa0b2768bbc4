// register offsets
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_ID = 12'h000;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_CTRL = 12'h004;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_STATUS = 12'h008;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_IRQ_STATUS = 12'h00C;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_IRQ_ENABLE = 12'h010;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_COAL_COUNT = 12'h014;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_COAL_TIMEOUT = 12'h018;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_FAULT = 12'h01C;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_JOB_CFG = 12'h020;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_STARVE_LIMIT = 12'h024;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_AXI_ATTR = 12'h028;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_STORE_FAULT = 12'h02C;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_STORE_COUNT = 12'h030;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_STORE_INJECT = 12'h034;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_Y_ARM = 12'h038;

localparam [EJ_APB_ADDR_W-1:0] EJ_REG_URG_BASE_LO = 12'h040;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_URG_BASE_HI = 12'h044;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_URG_SIZE = 12'h048;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_URG_PROD = 12'h04C;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_URG_CONS = 12'h050;

localparam [EJ_APB_ADDR_W-1:0] EJ_REG_NRM_BASE_LO = 12'h060;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_NRM_BASE_HI = 12'h064;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_NRM_SIZE = 12'h068;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_NRM_PROD = 12'h06C;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_NRM_CONS = 12'h070;

localparam [EJ_APB_ADDR_W-1:0] EJ_REG_RES_BASE_LO = 12'h080;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_RES_BASE_HI = 12'h084;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_RES_SIZE = 12'h088;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_RES_PROD = 12'h08C;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_RES_CONS = 12'h090;

// windows
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_CHMAP = 12'h100;
localparam [EJ_APB_ADDR_W-1:0] EJ_REG_CAL = 12'h200;
localparam EJ_REG_CAL_WORDS = EJ_CAL_SETS * EJ_CH_MAX;

// field positions
localparam EJ_CTRL_ENABLE = 0;
localparam EJ_CTRL_ABORT = 1;
localparam EJ_STATUS_BUSY = 0;
localparam EJ_STATUS_ABORTING = 1;
localparam EJ_STATUS_STOPPED = 2;
localparam EJ_STATUS_PENDING_LSB = 16;
localparam EJ_IRQ_DONE = 0;
localparam EJ_IRQ_ERROR = 1;
localparam EJ_IRQ_ABORT_DONE = 2;
localparam EJ_IRQ_STORE_FAULT = 3;
localparam EJ_IRQ_W = 4;
localparam EJ_JOB_CFG_THRESH_LSB = 0;
localparam EJ_JOB_CFG_LOAD_LSB = 8;
localparam EJ_AXI_ATTR_CACHE_LSB = 0;
localparam EJ_AXI_ATTR_PROT_LSB = 4;
localparam EJ_STORE_FAULT_VALID = 0;
localparam EJ_STORE_FAULT_FIELD = 1;
localparam EJ_STORE_FAULT_BANK_LSB = 2;
localparam EJ_STORE_FAULT_WORD_LSB = 5;
localparam EJ_STORE_FAULT_PHASE_LSB = 12;
localparam EJ_STORE_INJECT_A = 0;
localparam EJ_STORE_INJECT_V = 1;
localparam EJ_Y_ARM_LY_LSB = 0;
localparam EJ_DESC_RING_ALIGN = 5;
localparam EJ_RES_RING_ALIGN = 6;

// reset values and limits
localparam [EJ_THRESH_W-1:0] EJ_THRESH_RESET = 5'd16;
localparam [EJ_RING_SIZE_W-1:0] EJ_RING_SIZE_MIN = 11'd2;
localparam [EJ_RING_SIZE_W-1:0] EJ_RING_SIZE_MAX = 11'd1024;
localparam [2*EJ_CAL_W-1:0] EJ_CAL_UNITY = 32'h0000_4000;
localparam [EJ_L_W-1:0] EJ_LY_MAX = 6'd29;

localparam [31:0] EJ_ID_VALUE = 32'h454A_0102;
