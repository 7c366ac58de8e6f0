`include "sk_defs.vh"

module sk_evt_irq (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      written,
    input  wire                      dropped,
    input  wire                      cw_irq,
    input  wire                      halt_set,
    input  wire                      halt_clear,
    input  wire                      cfg_msi_en,
    input  wire [      `SK_PA_W-1:0] cfg_msi_addr,
    input  wire [              31:0] cfg_msi_data,
    input  wire [     `SK_IRQ_W-1:0] cfg_irq_en,
    input  wire [     `SK_IRQ_W-1:0] cfg_irq_clr,
    output wire                      msi_valid,
    input  wire                      msi_ready,
    output wire [`SK_AXI_ADDR_W-1:0] msi_addr,
    output wire [`SK_AXI_DATA_W-1:0] msi_data,
    output wire [`SK_AXI_STRB_W-1:0] msi_strb,
    input  wire                      mb_valid,
    input  wire [  `SK_AXI_ID_W-1:0] mb_id,
    output wire [     `SK_IRQ_W-1:0] st_irq_status,
    output wire                      irq
);

  localparam LANE_LO = 2;
  localparam LANE_W = 2;
  localparam WORD_BYTES = 4;
  localparam WORD_W = 32;
  localparam LANES = `SK_AXI_DATA_W / WORD_W;

  reg [`SK_IRQ_W-1:0] status_reg;
  reg [`SK_IRQ_W-1:0] pending_reg;
  reg                 flight_reg;
  reg                 irq_reg;

  reg [`SK_IRQ_W-1:0] set;
  always @* begin
    set                   = {`SK_IRQ_W{1'b0}};
    set[`SK_IRQ_EVENT]    = written;
    set[`SK_IRQ_OVERFLOW] = dropped;
    set[`SK_IRQ_CWAIT]    = cw_irq;
    set[`SK_IRQ_HALTED]   = halt_set;
  end

  // a cause sends a message only when its bit goes from clear to set
  wire [`SK_IRQ_W-1:0] kept = status_reg & ~cfg_irq_clr;
  wire [`SK_IRQ_W-1:0] rise = set & ~kept & cfg_irq_en;

  // the halted message waits for the events queued ahead of it
  reg  [`SK_IRQ_W-1:0] ready_mask;
  always @* begin
    ready_mask                 = {`SK_IRQ_W{1'b1}};
    ready_mask[`SK_IRQ_HALTED] = halt_clear;
  end
  wire [`SK_IRQ_W-1:0] eligible = pending_reg & ready_mask;
  wire [`SK_IRQ_W-1:0] pick = eligible & ~(eligible - 1'b1);
  wire                 send = msi_valid && msi_ready;
  wire                 msi_resp = mb_valid && (mb_id == `SK_AXI_ID_MSI_WR);

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg  <= {`SK_IRQ_W{1'b0}};
      pending_reg <= {`SK_IRQ_W{1'b0}};
      flight_reg  <= 1'b0;
      irq_reg     <= 1'b0;
    end else begin
      status_reg <= kept | set;
      if (!cfg_msi_en) begin
        pending_reg <= {`SK_IRQ_W{1'b0}};
      end else begin
        pending_reg <= (pending_reg & ~(send ? pick : {`SK_IRQ_W{1'b0}})) | rise;
      end
      if (send) begin
        flight_reg <= 1'b1;
      end else if (msi_resp) begin
        flight_reg <= 1'b0;
      end
      irq_reg <= !cfg_msi_en && (|(status_reg & cfg_irq_en));
    end
  end

  assign msi_valid = (|eligible) && !flight_reg && cfg_msi_en;
  assign msi_addr = cfg_msi_addr;
  assign msi_data = {LANES{cfg_msi_data}};
  assign msi_strb = {{(`SK_AXI_STRB_W - WORD_BYTES) {1'b0}}, {WORD_BYTES{1'b1}}}
      << {cfg_msi_addr[LANE_LO+LANE_W-1:LANE_LO], {LANE_W{1'b0}}};
  assign st_irq_status = status_reg;
  assign irq = irq_reg;

endmodule
