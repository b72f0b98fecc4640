// Memory-code store shared by the engines, read on a fixed schedule per slot.
module sgn_code_ram
  import sgn_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_ra_start,
    input  logic [NUM_ENGINES-1:0][1:0][CODE_AW-1:0] i_rd_addr,
    output logic [    CODE_DW-1:0]                   o_rd_data,
    input  logic                                     i_code_we,
    input  logic [    CODE_AW-1:0]                   i_code_addr,
    input  logic [    CODE_DW-1:0]                   i_code_wdata,
    output logic                                     o_code_wready,
    input  logic                                     i_acq_rd,
    input  logic [    CODE_AW-1:0]                   i_acq_addr,
    output logic                                     o_acq_ready,
    output logic                                     o_acq_valid,
    output logic [    CODE_DW-1:0]                   o_acq_data
);

  localparam int NUM_READS = 2 * NUM_ENGINES;
  localparam int FIRST_READ = CODE_RD_CYCLE0;
  localparam int LAST_READ = CODE_RD_CYCLE0 + NUM_READS - 1;

  // READ SCHEDULE
  // Bit k of the history is set k + 1 cycles after the read-ahead pulse, so
  // read n (engine n / 2, word n % 2) takes bit FIRST_READ - 1 + n.
  logic [LAST_READ-1:0] history_r;
  logic [LAST_READ-1:0] history_nxt;
  logic [NUM_READS-1:0] read_sel;
  logic [NUM_READS-1:0] read_sel_nxt;
  logic read_active;
  logic wready_r;
  logic wready_nxt;

  assign history_nxt = {history_r[LAST_READ-2:0], i_ra_start};
  assign read_sel = history_r[LAST_READ-1:FIRST_READ-1];
  assign read_sel_nxt = history_nxt[LAST_READ-1:FIRST_READ-1];
  assign read_active = |read_sel;
  assign wready_nxt = !(|read_sel_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
      wready_r  <= 1'b0;
    end else begin
      history_r <= history_nxt;
      wready_r  <= wready_nxt;
    end
  end

  // READ ADDRESS
  logic [NUM_READS-1:0][CODE_AW-1:0] read_addr_list;
  logic [CODE_AW-1:0] read_addr;

  assign read_addr_list = i_rd_addr;

  always_comb begin
    read_addr = '0;
    for (int n = 0; n < NUM_READS; n++) begin
      read_addr |= read_addr_list[n] & {CODE_AW{read_sel[n]}};
    end
  end

  // RAM PORT
  // The acquisition read takes a cycle that neither an engine read nor a
  // host write uses. An engine takes its word in the cycle after its own
  // read, so an acquisition word on the shared read data never reaches it.
  logic take_write;
  logic take_acq;
  logic acq_valid_r;
  logic ram_en;
  logic [CODE_AW-1:0] ram_addr;

  assign o_code_wready = wready_r;
  assign take_write = i_code_we && wready_r;
  assign o_acq_ready = wready_r && !i_code_we;
  assign take_acq = i_acq_rd && o_acq_ready;
  assign ram_en = read_active || take_write || take_acq;

  always_comb begin
    if (read_active) begin
      ram_addr = read_addr;
    end else if (i_code_we) begin
      ram_addr = i_code_addr;
    end else begin
      ram_addr = i_acq_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_valid_r <= 1'b0;
    end else begin
      acq_valid_r <= take_acq;
    end
  end

  assign o_acq_valid = acq_valid_r;
  assign o_acq_data  = o_rd_data;

  sgn_ram_sp #(
      .DEPTH(CODE_DEPTH),
      .WIDTH(CODE_DW)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (take_write),
      .i_addr (ram_addr),
      .i_wdata(i_code_wdata),
      .o_rdata(o_rd_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CODE_RD_CYCLE0 >= 1)
    else $fatal(1, "sgn_code_ram needs the first read after the read-ahead pulse");
  end

  a_write_outside_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_code_wready |-> !read_active)
  else $error("sgn_code_ram write ready in an engine read cycle");

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_sel))
  else $error("sgn_code_ram two engine reads in one cycle");

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ra_start |-> !(|history_r))
  else $error("sgn_code_ram read-ahead pulse inside the previous read window");

  a_acq_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_acq |-> !read_active && !take_write)
  else $error("sgn_code_ram acquisition read in an engine read or host write cycle");

  a_write_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_code_we && !o_code_wready |=>
      i_code_we && $stable(
      i_code_addr
  ) && $stable(
      i_code_wdata
  ))
  else $error("sgn_code_ram pending host write changed or withdrawn");
`endif

endmodule
