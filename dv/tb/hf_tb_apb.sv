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

  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_state_e;

  apb_state_e state = ApbIdle;
  apb_op_t op;
  bit in_reset = 1'b0;

  function automatic string describe(apb_op_t access);
    string name;
    name = reg_table.exists(int'(access.addr)) ? reg_table[int'(access.addr)].name : "unmapped";
    return $sformatf("apb %s 0x%04x (%s)", access.write ? "write" : "read", access.addr, name);
  endfunction

  // Check one completed access against the register model
  function automatic void check_access(apb_op_t access, logic [31:0] rdata, bit err);
    bit refused;
    int addr;
    logic [31:0] want;
    bit known;
    addr = int'(access.addr);
    refused = reg_refused(access.write, addr);
    if (access.write) apb_writes++;
    else apb_reads++;
    if (refused) apb_refused++;
    if (err != refused) begin
      tb_error($sformatf("%s: pslverr %0d, expected %0d", describe(access), err, refused));
      return;
    end
    if (!access.write) begin
      apb_last_read = rdata;
      apb_last_read_cycle = cycle;
    end
    apb_last_err = err;

    // Follow the shadow words
    if (access.write) begin
      if (!refused && reg_table[addr].kind == RegCfg) begin
        reg_shadow[addr] = access.data & reg_table[addr].mask;
      end
      tb_pass();
      return;
    end

    // Refused reads return zero, configuration reads the shadow, constants their value
    known = 1'b1;
    if (refused) want = '0;
    else if (reg_table[addr].kind == RegCfg) want = reg_shadow[addr];
    else if (reg_table[addr].kind == RegRoConst) want = reg_table[addr].reset_value;
    else known = 1'b0;
    if (known && rdata != want) begin
      tb_error($sformatf("%s: read 0x%08x, expected 0x%08x", describe(access), rdata, want));
      return;
    end
    if (access.has_expect && (rdata & access.expect_mask) != access.expect_value) begin
      tb_error($sformatf(
               "%s: read 0x%08x, expected 0x%08x under mask 0x%08x",
               describe(
                   access
               ),
               rdata,
               access.expect_value,
               access.expect_mask
               ));
      return;
    end
    tb_pass();
  endfunction

  // Every access ends in its first access phase. Without the register block it ends with an
  // error and zero data; with it the ID register and configuration writes must succeed.
  function automatic bit access_ok();
    if (waited != 0) return 1'b0;
    if (!RegsBuilt) return pslverr_i && prdata_i == '0;
    case (op.check)
      ApbReadId: return !pslverr_i && prdata_i == IdValue;
      ApbCfgWrite: return !pslverr_i;
      default: return 1'b1;
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Keep an access launched for the release; its setup phase is the first cycle after it
      if (!(state == ApbSetup && apb_busy)) begin
        state = ApbIdle;
        apb_busy = 1'b0;
        psel_o <= 1'b0;
        penable_o <= 1'b0;
        pwrite_o <= 1'b0;
        paddr_o <= '0;
        pwdata_o <= '0;
        if (apb_at_release && apb_q.size() > 0) begin
          op = apb_q.pop_front();
          apb_at_release = 1'b0;
          apb_busy = 1'b1;
          psel_o <= 1'b1;
          pwrite_o <= op.write;
          paddr_o <= op.addr;
          pwdata_o <= op.data;
          state = ApbSetup;
        end
      end
    end else begin
      in_reset = 1'b0;
      sync_commit();
      case (state)
        ApbIdle: begin
          if (apb_q.size() > 0) begin
            op = apb_q.pop_front();
            apb_busy = 1'b1;
            psel_o <= 1'b1;
            penable_o <= 1'b0;
            pwrite_o <= op.write;
            paddr_o <= op.addr;
            pwdata_o <= op.data;
            state = ApbSetup;

            // The active copy changes at the end of the access phase, two edges on. Requests
            // sent from the next edge on reach the decoder after it.
            if (op.write && int'(op.addr) == reg_offset(
                    "COMMIT"
                ) && (op.data & reg_const(
                    "HF_PMC_COMMIT_GO"
                )) != 0) begin
              commit_cycle = cycle + 1;
            end
          end
        end
        ApbSetup: begin
          apb_setup_cycle = cycle;
          penable_o <= 1'b1;
          state = ApbAccess;
        end
        default: begin
          if (pready_i) begin
            if (!access_ok()) begin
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

            // Tell the host link that a register-started port reset request changed
            if (op.rst_host >= 0) reg_rst[op.rst_host] = op.rst_value;
            note_progress();
            apb_completed++;
            apb_busy = 1'b0;
            psel_o <= 1'b0;
            penable_o <= 1'b0;
            state = ApbIdle;
          end else if (++waited > WaitLimit) begin
            tb_error($sformatf("apb 0x%04x: no pready after %0d cycles", op.addr, waited));
            psel_o <= 1'b0;
            penable_o <= 1'b0;
            apb_busy = 1'b0;
            state = ApbIdle;
          end
        end
      endcase
    end
  end

endmodule
