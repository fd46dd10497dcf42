// APB driver and checker

module hf_tb_apb
  import hf_pkg::*;
  import hf_tb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    output logic                     psel_o,
    output logic                     penable_o,
    output logic                     pwrite_o,
    output logic [HF_APB_ADDR_W-1:0] paddr_o,
    output logic [HF_APB_DATA_W-1:0] pwdata_o,
    input  logic [HF_APB_DATA_W-1:0] prdata_i,
    input  logic                     pready_i,
    input  logic                     pslverr_i
);

  localparam int WaitLimit = 16;

  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_state_e;

  apb_state_e state = ApbIdle;
  apb_op_t op;
  int waited = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state = ApbIdle;
      psel_o <= 1'b0;
      penable_o <= 1'b0;
      pwrite_o <= 1'b0;
      paddr_o <= '0;
      pwdata_o <= '0;
    end else begin
      case (state)
        ApbIdle: begin
          if (apb_q.size() > 0) begin
            op = apb_q.pop_front();
            psel_o <= 1'b1;
            penable_o <= 1'b0;
            pwrite_o <= op.write;
            paddr_o <= op.addr;
            pwdata_o <= op.data;
            state = ApbSetup;
          end
        end
        ApbSetup: begin
          penable_o <= 1'b1;
          waited = 0;
          state  = ApbAccess;
        end
        default: begin
          // Without a register block every access ends at once with an error
          if (pready_i) begin
            if (waited != 0 || !pslverr_i || prdata_i != '0) begin
              tb_error($sformatf(
                       "apb %s 0x%04x: waited %0d, pslverr %0d, prdata 0x%08x",
                       op.write ? "write" : "read",
                       op.addr,
                       waited,
                       pslverr_i,
                       prdata_i
                       ));
            end else begin
              tb_pass();
            end
            note_progress();
            psel_o <= 1'b0;
            penable_o <= 1'b0;
            state = ApbIdle;
          end else if (++waited > WaitLimit) begin
            tb_error($sformatf("apb 0x%04x: no pready after %0d cycles", op.addr, waited));
            psel_o <= 1'b0;
            penable_o <= 1'b0;
            state = ApbIdle;
          end
        end
      endcase
    end
  end

endmodule
