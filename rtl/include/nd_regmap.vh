// BAR0 and firmware register offsets (byte addresses)

// BAR0 controller registers
localparam BAR_CAP_LO = 14'h0000;
localparam BAR_CAP_HI = 14'h0004;
localparam BAR_VS = 14'h0008;
localparam BAR_INTMS = 14'h000C;
localparam BAR_INTMC = 14'h0010;
localparam BAR_CC = 14'h0014;
localparam BAR_CSTS = 14'h001C;
localparam BAR_AQA = 14'h0024;
localparam BAR_ASQ_LO = 14'h0028;
localparam BAR_ASQ_HI = 14'h002C;
localparam BAR_ACQ_LO = 14'h0030;
localparam BAR_ACQ_HI = 14'h0034;

// BAR0 windows
localparam BAR_DB_BASE = 14'h1000;
localparam BAR_MSIX_BASE = 14'h2000;
localparam BAR_PBA_BASE = 14'h3000;
