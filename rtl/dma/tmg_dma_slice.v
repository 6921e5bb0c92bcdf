// ---------------------------------------------------------------------------
// tmg_dma_slice.v : register slice with registered ready
// ---------------------------------------------------------------------------
`default_nettype none

module tmg_dma_slice #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              main_valid_reg;
  reg  [WIDTH-1:0] main_data_reg;
  reg              spare_valid_reg;
  reg  [WIDTH-1:0] spare_data_reg;
  wire             main_free;
  wire             accept;

  assign main_free = !main_valid_reg || m_ready;
  assign accept    = s_valid && !spare_valid_reg;

  // Occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else if (main_free) begin
      main_valid_reg  <= spare_valid_reg || accept;
      spare_valid_reg <= 1'b0;
    end else if (accept) begin
      spare_valid_reg <= 1'b1;
    end
  end

  // Payload
  // The output word is reset, so the AXI address and control fields are known
  // from the first reset on and not only from the first burst.
  always @(posedge clk) begin
    if (!rst_n) begin
      main_data_reg <= {WIDTH{1'b0}};
    end else if (main_free) begin
      if (spare_valid_reg) begin
        main_data_reg <= spare_data_reg;
      end else if (accept) begin
        main_data_reg <= s_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!main_free && accept) begin
      spare_data_reg <= s_data;
    end
  end

  assign s_ready = !spare_valid_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

endmodule

`default_nettype wire
