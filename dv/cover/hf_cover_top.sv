// Response kind cover points

module hf_cover_top
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic         [Cfg.NumHosts-1:0] rsp_valid_i,
    input hf_host_rsp_t [Cfg.NumHosts-1:0] rsp_i
);

  // Count every kind of response of every host
  for (genvar h = 0; h < Cfg.NumHosts; h++) begin : each_host
    logic read;
    logic write;
    assign read  = rsp_valid_i[h] && rsp_i[h].kind == HF_RSP_DATA;
    assign write = rsp_valid_i[h] && rsp_i[h].kind == HF_RSP_CPL;

    rsp_read_ok :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        read && rsp_i[h].status == HF_ST_OK && !rsp_i[h].poison);
    rsp_read_poison :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        read && rsp_i[h].status == HF_ST_OK && rsp_i[h].poison);
    rsp_write_ok :
    cover property (@(posedge clk_i) disable iff (!rst_ni) write && rsp_i[h].status == HF_ST_OK);
    rsp_decode_err :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_i[h] && rsp_i[h].status == HF_ST_DECODE_ERR);
    rsp_perm_err :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_i[h] && rsp_i[h].status == HF_ST_PERM_ERR);
    rsp_timeout :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_i[h] && rsp_i[h].status == HF_ST_TIMEOUT);
    rsp_mem_err :
    cover property (@(posedge clk_i) disable iff (!rst_ni) write && rsp_i[h].status == HF_ST_MEM_ERR);
  end

endmodule
