// ============================================================================
// aw_regs.vh : control register map
// ============================================================================

// ---- Offsets ----
localparam [11:0] AW_REG_ID              = 12'h000;
localparam [11:0] AW_REG_VERSION         = 12'h004;
localparam [11:0] AW_REG_CTRL            = 12'h008;
localparam [11:0] AW_REG_STATUS          = 12'h00C;
localparam [11:0] AW_REG_INT_STATUS      = 12'h010;
localparam [11:0] AW_REG_INT_ENABLE      = 12'h014;
localparam [11:0] AW_REG_ERR_STATUS      = 12'h018;
localparam [11:0] AW_REG_KV_BASE_LO      = 12'h020;
localparam [11:0] AW_REG_KV_BASE_HI      = 12'h024;
localparam [11:0] AW_REG_KV_HEADS        = 12'h028;
localparam [11:0] AW_REG_KV_INFLIGHT     = 12'h02C;
localparam [11:0] AW_REG_URING_BASE_LO   = 12'h040;
localparam [11:0] AW_REG_URING_BASE_HI   = 12'h044;
localparam [11:0] AW_REG_URING_SIZE      = 12'h048;
localparam [11:0] AW_REG_URING_PROD      = 12'h04C;
localparam [11:0] AW_REG_URING_CONS      = 12'h050;
localparam [11:0] AW_REG_BRING_BASE_LO   = 12'h060;
localparam [11:0] AW_REG_BRING_BASE_HI   = 12'h064;
localparam [11:0] AW_REG_BRING_SIZE      = 12'h068;
localparam [11:0] AW_REG_BRING_PROD      = 12'h06C;
localparam [11:0] AW_REG_BRING_CONS      = 12'h070;
localparam [11:0] AW_REG_CRING_BASE_LO   = 12'h080;
localparam [11:0] AW_REG_CRING_BASE_HI   = 12'h084;
localparam [11:0] AW_REG_CRING_SIZE      = 12'h088;
localparam [11:0] AW_REG_CRING_PROD      = 12'h08C;
localparam [11:0] AW_REG_CRING_CONS      = 12'h090;
localparam [11:0] AW_REG_CNT_ACCEPTED    = 12'h0A0;
localparam [11:0] AW_REG_CNT_COMPLETED   = 12'h0A4;
localparam [11:0] AW_REG_CNT_FAILED      = 12'h0A8;
localparam [11:0] AW_REG_CNT_PAGES       = 12'h0AC;
localparam [11:0] AW_REG_CNT_SATURATIONS = 12'h0B0;

// ---- Fields ----
localparam AW_VERSION_VERSION_LSB    = 0;
localparam AW_VERSION_VERSION_W      = 16;
localparam AW_VERSION_VARIANT_LSB    = 16;
localparam AW_VERSION_VARIANT_W      = 2;
localparam AW_CTRL_ENABLE_LSB        = 0;
localparam AW_CTRL_ENABLE_W          = 1;
localparam AW_STATUS_BUSY_LSB        = 0;
localparam AW_STATUS_BUSY_W          = 4;
localparam AW_STATUS_URGENT_LSB      = 4;
localparam AW_STATUS_URGENT_W        = 4;
localparam AW_STATUS_PARKED_LSB      = 8;
localparam AW_STATUS_PARKED_W        = 4;
localparam AW_INT_STATUS_DONE_LSB    = 0;
localparam AW_INT_STATUS_DONE_W      = 1;
localparam AW_INT_STATUS_FAILED_LSB  = 1;
localparam AW_INT_STATUS_FAILED_W    = 1;
localparam AW_INT_STATUS_RECERR_LSB  = 2;
localparam AW_INT_STATUS_RECERR_W    = 1;
localparam AW_INT_ENABLE_DONE_LSB    = 0;
localparam AW_INT_ENABLE_DONE_W      = 1;
localparam AW_INT_ENABLE_FAILED_LSB  = 1;
localparam AW_INT_ENABLE_FAILED_W    = 1;
localparam AW_INT_ENABLE_RECERR_LSB  = 2;
localparam AW_INT_ENABLE_RECERR_W    = 1;
localparam AW_ERR_STATUS_RECERR_LSB  = 0;
localparam AW_ERR_STATUS_RECERR_W    = 1;
localparam AW_ERR_STATUS_INDEX_LSB   = 16;
localparam AW_ERR_STATUS_INDEX_W     = 16;
localparam AW_KV_BASE_LO_ADDR_LSB    = 15;
localparam AW_KV_BASE_LO_ADDR_W      = 17;
localparam AW_KV_BASE_HI_ADDR_LSB    = 0;
localparam AW_KV_BASE_HI_ADDR_W      = 16;
localparam AW_KV_HEADS_COUNT_LSB     = 0;
localparam AW_KV_HEADS_COUNT_W       = 9;
localparam AW_KV_INFLIGHT_LIMIT_LSB  = 0;
localparam AW_KV_INFLIGHT_LIMIT_W    = 6;
localparam AW_RING_BASE_LO_ADDR_LSB  = 6;
localparam AW_RING_BASE_LO_ADDR_W    = 26;
localparam AW_CRING_BASE_LO_ADDR_LSB = 4;
localparam AW_CRING_BASE_LO_ADDR_W   = 28;
localparam AW_RING_BASE_HI_ADDR_LSB  = 0;
localparam AW_RING_BASE_HI_ADDR_W    = 16;
localparam AW_RING_SIZE_LOG2_LSB     = 0;
localparam AW_RING_SIZE_LOG2_W       = 4;
localparam AW_RING_INDEX_VALUE_LSB   = 0;
localparam AW_RING_INDEX_VALUE_W     = 16;

// ---- Reset values ----
localparam [31:0] AW_ID_RST              = 32'h4157_4154;
localparam [31:0] AW_VERSION_B16_RST     = 32'h0000_0104;
localparam [31:0] AW_VERSION_I8_RST      = 32'h0001_0104;
localparam [31:0] AW_VERSION_F8_RST      = 32'h0003_0104;
localparam [31:0] AW_CTRL_RST            = 32'h0000_0000;
localparam [31:0] AW_KV_HEADS_RST        = 32'h0000_0001;
localparam [31:0] AW_KV_INFLIGHT_RST     = 32'h0000_0010;
localparam [31:0] AW_RING_SIZE_RST       = 32'h0000_0000;
localparam [31:0] AW_INT_ENABLE_RST      = 32'h0000_0000;
