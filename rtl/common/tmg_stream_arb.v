// ---------------------------------------------------------------------------
// tmg_stream_arb.v : two-input round-robin stream arbiter
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_stream_arb #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [      1:0] s_valid,
    output wire [      1:0] s_ready,
    input  wire [2*WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  // ===========================================================================
  // Grant
  // ===========================================================================
  // A grant holds while its offer waits, so an offered payload stays stable
  // at the output; otherwise the input that went last loses a tie.
  reg        last_reg;
  reg        locked_reg;
  reg        lock_owner_reg;
  wire       choice;
  wire       owner;

  assign choice = (s_valid == 2'b11) ? ~last_reg : s_valid[1];
  assign owner  = locked_reg ? lock_owner_reg : choice;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg       <= 1'b1;
      locked_reg     <= 1'b0;
      lock_owner_reg <= 1'b0;
    end else begin
      locked_reg     <= m_valid && !m_ready;
      lock_owner_reg <= owner;
      if (m_valid && m_ready) begin
        last_reg <= owner;
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  assign m_valid = s_valid[owner];
  assign m_data  = owner ? s_data[WIDTH+:WIDTH] : s_data[0+:WIDTH];
  assign s_ready = {owner && m_ready, !owner && m_ready};

endmodule

`default_nettype wire
