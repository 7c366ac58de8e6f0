`include "sk_irm_defs.vh"

module sk_irm_log_irq (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     written,
    input  wire                     overflow,
    input  wire                     ev_cwait,
    input  wire                     ev_halted,
    input  wire                     ev_contain,
    input  wire                     cfg_msg_en,
    input  wire [  `IRM_DEST_W-1:0] cfg_msg_dest,
    input  wire [`IRM_VECTOR_W-1:0] cfg_msg_vector,
    input  wire [  `IRM_KIND_W-1:0] cfg_msg_kind,
    input  wire [   `IRM_IRQ_W-1:0] cfg_irq_enable,
    input  wire [   `IRM_IRQ_W-1:0] cfg_irq_clear,
    output wire                     own_valid,
    input  wire                     own_ready,
    output wire [  `IRM_DEST_W-1:0] own_dest,
    output wire [`IRM_VECTOR_W-1:0] own_vector,
    output wire [  `IRM_KIND_W-1:0] own_kind,
    output wire [   `IRM_IRQ_W-1:0] st_irq_status,
    output wire                     irq
);

  reg [   `IRM_IRQ_W-1:0] status_reg;
  reg                     own_valid_reg;
  reg [  `IRM_DEST_W-1:0] own_dest_reg;
  reg [`IRM_VECTOR_W-1:0] own_vector_reg;
  reg [  `IRM_KIND_W-1:0] own_kind_reg;
  reg                     irq_reg;

  reg [   `IRM_IRQ_W-1:0] set;
  always @* begin
    set                    = {`IRM_IRQ_W{1'b0}};
    set[`IRM_IRQ_FAULT]    = written;
    set[`IRM_IRQ_OVERFLOW] = overflow;
    set[`IRM_IRQ_CWAIT]    = ev_cwait;
    set[`IRM_IRQ_HALTED]   = ev_halted;
    set[`IRM_IRQ_CONTAIN]  = ev_contain;
  end

  // A clear takes effect before a set of the same cycle, so a bit cleared and
  // set together counts as rising and is not lost to the message.
  wire [`IRM_IRQ_W-1:0] kept = status_reg & ~cfg_irq_clear;
  wire [`IRM_IRQ_W-1:0] rise = set & ~kept & cfg_irq_enable;
  wire raise = cfg_msg_en && (|rise);
  wire send = own_valid_reg && own_ready;
  wire load = raise && (!own_valid_reg || send);

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg    <= {`IRM_IRQ_W{1'b0}};
      own_valid_reg <= 1'b0;
      irq_reg       <= 1'b0;
    end else begin
      status_reg    <= kept | set;
      own_valid_reg <= raise || (own_valid_reg && !send);
      irq_reg       <= !cfg_msg_en && (|(status_reg & cfg_irq_enable));
    end
  end

  // message fields are taken when the message becomes pending
  always @(posedge clk) begin
    if (load) begin
      own_dest_reg   <= cfg_msg_dest;
      own_vector_reg <= cfg_msg_vector;
      own_kind_reg   <= cfg_msg_kind;
    end
  end

  assign own_valid = own_valid_reg;
  assign own_dest = own_dest_reg;
  assign own_vector = own_vector_reg;
  assign own_kind = own_kind_reg;
  assign st_irq_status = status_reg;
  assign irq = irq_reg;

endmodule
