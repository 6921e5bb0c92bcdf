// ---------------------------------------------------------------------------
// tb_codecon_tables.v : registered read ports of the code construction ROMs
// ---------------------------------------------------------------------------
`default_nettype none

module tb_codecon_tables (
    input  wire         clk,
    input  wire [  5:0] seq_row,
    input  wire [  3:0] seq_log2n,
    output reg  [159:0] seq_data,
    output reg  [  5:0] seq_top_row,
    input  wire [  4:0] ilv_group,
    output reg  [ 63:0] ilv_data,
    output reg  [  7:0] ilv_valid,
    input  wire [  4:0] subblock_block,
    output reg  [  4:0] subblock_source,
    input  wire [  7:0] column_value,
    output reg  [ 23:0] column_data
);

  wire [159:0] seq_data_rom;
  wire [  5:0] seq_top_row_rom;
  wire [ 63:0] ilv_data_rom;
  wire [  7:0] ilv_valid_rom;
  wire [  4:0] subblock_source_rom;
  wire [ 23:0] column_data_rom;

  tmg_relseq_rom u_relseq_rom (
      .row     (seq_row),
      .row_data(seq_data_rom),
      .log2n   (seq_log2n),
      .top_row (seq_top_row_rom)
  );

  tmg_ilv_rom u_ilv_rom (
      .group      (ilv_group),
      .group_data (ilv_data_rom),
      .group_valid(ilv_valid_rom)
  );

  tmg_subblock_rom u_subblock_rom (
      .block (subblock_block),
      .source(subblock_source_rom)
  );

  tmg_column_rom u_column_rom (
      .value (column_value),
      .column(column_data_rom)
  );

  always @(posedge clk) begin
    seq_data        <= seq_data_rom;
    seq_top_row     <= seq_top_row_rom;
    ilv_data        <= ilv_data_rom;
    ilv_valid       <= ilv_valid_rom;
    subblock_source <= subblock_source_rom;
    column_data     <= column_data_rom;
  end

endmodule

`default_nettype wire
