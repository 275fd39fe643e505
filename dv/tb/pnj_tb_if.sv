interface pnj_tb_if (
  input logic clk
);
  logic rst_n;

  logic req_valid;
  logic req_ready;
  logic [330:0] req;
  logic rsp_valid;
  logic rsp_ready;
  logic [58:0] rsp;

  logic cmd_tvalid;
  logic cmd_tready;
  logic [63:0] cmd_tdata;
  logic cmd_tlast;
  logic cpl_tvalid;
  logic cpl_tready;
  logic [63:0] cpl_tdata;
  logic cpl_tlast;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic irq;
endinterface
