module sk_csr_rr #(
    parameter N = 3
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] valid,
    input  wire [N-1:0] credit_next,
    input  wire         space_next,
    output wire [N-1:0] ready
);

  // ready is a register, so no path runs from a source valid to a ready; a
  // source that waits is granted one cycle later, and the last taken source
  // keeps ready while no other waits, so one source can stream
  reg     [  N-1:0] ready_reg;
  reg     [  N-1:0] ready_next;
  reg     [  N-1:0] choose;

  // bit s*N+j of the order is set while requester j comes before requester s
  reg     [N*N-1:0] order_reg;
  reg     [N*N-1:0] order_next;

  wire    [  N-1:0] fire = valid & ready_reg;
  wire    [  N-1:0] waiting = valid & ~ready_reg & credit_next;
  integer           s;
  integer           g;

  function [N*N-1:0] order_after;
    input integer last;
    integer ps;
    integer pj;
    integer a;
    integer b;
    begin
      order_after = {(N * N) {1'b0}};
      for (a = 0; a < N; a = a + 1) begin
        for (b = 0; b < N; b = b + 1) begin
          ps = a - last - 1;
          pj = b - last - 1;
          if (ps < 0) begin
            ps = ps + N;
          end
          if (pj < 0) begin
            pj = pj + N;
          end
          order_after[a*N+b] = (pj < ps);
        end
      end
    end
  endfunction

  always @(*) begin
    order_next = order_reg;
    for (g = 0; g < N; g = g + 1) begin
      if (fire[g]) begin
        order_next = order_after(g);
      end
    end
  end

  always @(*) begin
    for (s = 0; s < N; s = s + 1) begin
      choose[s] = waiting[s] && !(|(waiting & order_next[s*N+:N]));
    end
    if (!space_next) begin
      ready_next = {N{1'b0}};
    end else if (|waiting) begin
      ready_next = choose;
    end else if (|fire) begin
      ready_next = fire & credit_next;
    end else begin
      ready_next = ready_reg & credit_next;
    end
  end

  assign ready = ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= {N{1'b0}};
      order_reg <= order_after(N - 1);
    end else begin
      ready_reg <= ready_next;
      order_reg <= order_next;
    end
  end

endmodule
