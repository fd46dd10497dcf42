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
  bit launched_in_reset = 1'b0;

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
    if (access.write) status_at_reset = 1'b0;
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
    else if (status_at_reset) want = reg_table[addr].reset_value;
    else known = 1'b0;
    if (!refused && status_at_reset && reg_table[addr].kind inside {RegRo, RegIndirect}) begin
      status_reset_reads++;
    end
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

  // Checks a test asks for besides the register model
  function automatic bit check_ok();
    case (op.check)
      ApbReadId: return !pslverr_i && prdata_i == IdValue;
      ApbCfgWrite: return !pslverr_i;
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit is_commit(apb_op_t access);
    return access.write && int'(access.addr) == reg_offset("COMMIT") &&
        (access.data & reg_const("HF_PMC_COMMIT_GO")) != 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Return the register model and the decoder map to their reset state, and drop the
      // access in flight because rst_ni cuts it
      if (!in_reset) begin
        in_reset = 1'b1;
        reg_model_reset();
        hf_model_default_map();
        hf_model_set_inject(0, 0, 0, 0, 0, 0);
        for (int h = 0; h < NumHosts; h++) reg_rst[h] <= 1'b0;
        state = ApbIdle;
        apb_busy = 1'b0;
      end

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
          launched_in_reset = 1'b1;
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
            launched_in_reset = 1'b0;

            // The active copy changes at the end of the access phase, two edges on. Requests
            // sent from the next edge on reach the decoder after it.
            if (is_commit(op)) commit_cycle = cycle + 1;
          end
        end
        ApbSetup: begin
          apb_setup_cycle = cycle;
          if (launched_in_reset && is_commit(op)) commit_cycle = cycle;
          penable_o <= 1'b1;
          state = ApbAccess;
        end
        default: begin
          // The block has no wait states
          if (!pready_i) tb_error($sformatf("%s: pready low in the access phase", describe(op)));
          check_access(op, prdata_i, pslverr_i);
          if (!check_ok()) begin
            tb_error($sformatf("%s: pslverr %0d, prdata 0x%08x", describe(op), pslverr_i, prdata_i
                     ));
          end

          // Drive the register-started port reset requests from the active HOST_CTRL words.
          // The commit is applied here at the latest, so the host links see the request from
          // the next edge on, as they would see the port.
          if (is_commit(op)) begin
            if (commit_cycle >= 0) begin
              commit_cycle = -1;
              reg_apply_commit();
            end
            for (int h = 0; h < NumHosts; h++) begin
              reg_rst[h] <= (reg_active[reg_offset($sformatf("HOST_CTRL[%0d]", h))] &
                             reg_const("HF_PMC_HOST_CTRL_PORT_RST")) != 0;
            end
          end
          note_progress();
          apb_completed++;
          apb_busy = 1'b0;
          psel_o <= 1'b0;
          penable_o <= 1'b0;
          state = ApbIdle;
        end
      endcase
    end
  end

endmodule
