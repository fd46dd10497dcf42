// Key-change rule harness

module hf_fv_keys
  import hf_pkg::*;
#(
    parameter int unsigned NumSubch = 2,
    parameter int unsigned KeyIds   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Key commands, free in every cycle
    input logic                            stage_wr_valid_i,
    input logic        [              2:0] stage_wr_index_i,
    input logic        [HF_APB_DATA_W-1:0] stage_wr_data_i,
    input logic                            cmd_valid_i,
    input hf_key_cmd_t                     cmd_i,
    input logic                            path_busy_i,

    // Extent counts and keyed commands, free under the rules below
    input logic                                                             ext_inc_valid_i,
    input logic [HF_KEY_ID_W-1:0]                                           ext_inc_id_i,
    input logic                                                             ext_dec_valid_i,
    input logic [HF_KEY_ID_W-1:0]                                           ext_dec_id_i,
    input logic [   NumSubch-1:0]                                           issue_valid_i,
    input logic [   NumSubch-1:0][        HF_KEY_ID_W-1:0]                  issue_id_i,
    input logic [   NumSubch-1:0][HF_KEY_RETIRE_PORTS-1:0]                  retire_valid_i,
    input logic [   NumSubch-1:0][HF_KEY_RETIRE_PORTS-1:0][HF_KEY_ID_W-1:0] retire_id_i
);

  function automatic hf_cfg_t small_cfg();
    hf_cfg_t cfg;
    cfg = HF_CFG_DEFAULT;
    cfg.NumHosts = 2;
    cfg.NumSubch = NumSubch;
    cfg.RdCtx = 2;
    cfg.WrCtx = 2;
    cfg.KeyIds = KeyIds;
    return cfg;
  endfunction

  localparam hf_cfg_t Cfg = small_cfg();
  localparam int unsigned MaxInFlight = Cfg.RdCtx + Cfg.WrCtx;
  localparam int unsigned ShadowW = $clog2(MaxInFlight + 1) + 2;

  logic mgr_busy;
  logic key_wr_valid;
  hf_key_wr_t key_wr;
  hf_key_info_t [KeyIds-1:0] info;
  logic [KeyIds-1:0] key_valid;
  logic [NumSubch-1:0][KeyIds-1:0] store_busy;
  logic [KeyIds-1:0] key_busy;
  logic [NumSubch-1:0][KeyIds-1:0][ShadowW-1:0] shadow_q;

  // Start in reset, then leave it for good
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  hf_key_mgr #(
      .Cfg(Cfg)
  ) u_mgr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stage_wr_valid_i(stage_wr_valid_i),
      .stage_wr_index_i(stage_wr_index_i),
      .stage_wr_data_i (stage_wr_data_i),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_i           (cmd_i),
      .path_busy_i     (path_busy_i),
      .busy_o          (mgr_busy),
      .status_o        (),
      .event_valid_o   (),
      .event_o         (),
      .ext_inc_valid_i (ext_inc_valid_i),
      .ext_inc_id_i    (ext_inc_id_i),
      .ext_dec_valid_i (ext_dec_valid_i),
      .ext_dec_id_i    (ext_dec_id_i),
      .key_busy_i      (key_busy),
      .key_wr_valid_o  (key_wr_valid),
      .key_wr_o        (key_wr),
      .info_o          (info),
      .key_valid_o     (key_valid),
      .key_owner_o     ()
  );

  for (genvar s = 0; s < NumSubch; s++) begin : gen_subch
    hf_key_store #(
        .Cfg(Cfg)
    ) u_store (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .key_wr_valid_i      (key_wr_valid),
        .key_wr_i            (key_wr),
        .ext_wr_valid_i      (1'b0),
        .ext_wr_i            ('0),
        .ext_rd_valid_i      (1'b0),
        .ext_rd_slot_i       ('0),
        .ext_rd_id_o         (),
        .tweak_key_rd_valid_i(1'b0),
        .tweak_key_rd_id_i   ('0),
        .tweak_key_rd_o      (),
        .enc_key_rd_valid_i  (1'b0),
        .enc_key_rd_id_i     ('0),
        .enc_key_rd_o        (),
        .dec_key_rd_valid_i  ('0),
        .dec_key_rd_id_i     ('0),
        .dec_key_rd_o        (),
        .issue_valid_i       (issue_valid_i[s]),
        .issue_id_i          (issue_id_i[s]),
        .retire_valid_i      (retire_valid_i[s]),
        .retire_id_i         (retire_id_i[s]),
        .busy_o              (store_busy[s]),
        .ready_o             ()
    );
  end

  // OR the busy bits of every subchannel
  always_comb begin
    key_busy = '0;
    for (int s = 0; s < NumSubch; s++) key_busy |= store_busy[s];
  end

  // Count the commands in flight as the environment sees them
  logic [NumSubch-1:0][KeyIds-1:0][ShadowW-1:0] shadow_d;

  always_comb begin
    shadow_d = shadow_q;
    for (int s = 0; s < NumSubch; s++) begin
      for (int k = 0; k < KeyIds; k++) begin
        if (issue_valid_i[s] && 32'(issue_id_i[s]) == k) shadow_d[s][k] += 1'b1;
        for (int p = 0; p < HF_KEY_RETIRE_PORTS; p++) begin
          if (retire_valid_i[s][p] && 32'(retire_id_i[s][p]) == k) shadow_d[s][k] -= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shadow_q <= '0;
    else shadow_q <= shadow_d;
  end

  // Extent counts change only during an extent command, which the command path
  // reports as busy, and an add or share names a valid key ID
  always_comb begin
    if (ext_inc_valid_i || ext_dec_valid_i) assume (path_busy_i);
    if (ext_inc_valid_i) begin
      assume (ext_inc_id_i != '0 && 32'(ext_inc_id_i) < KeyIds);
      assume (key_valid[ext_inc_id_i[1:0]] && !mgr_busy);
      assume (32'(info[ext_inc_id_i[1:0]].extents) < KeyIds);
    end
    if (ext_dec_valid_i) begin
      assume (ext_dec_id_i != '0 && 32'(ext_dec_id_i) < KeyIds);
      assume (info[ext_dec_id_i[1:0]].extents != '0 && !mgr_busy && !ext_inc_valid_i);
    end
  end

  // A command issues only for a key ID that an extent holds, and retires once
  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      if (issue_valid_i[s]) begin
        assume (issue_id_i[s] != '0 && 32'(issue_id_i[s]) < KeyIds);
        assume (info[issue_id_i[s][1:0]].extents != '0);
        assume (32'(shadow_q[s][issue_id_i[s][1:0]]) < MaxInFlight);
      end
      for (int p = 0; p < HF_KEY_RETIRE_PORTS; p++) begin
        if (retire_valid_i[s][p]) begin
          int unsigned earlier;
          earlier = 0;
          for (int q = 0; q < p; q++) begin
            if (retire_valid_i[s][q] && retire_id_i[s][q] == retire_id_i[s][p]) earlier++;
          end
          assume (retire_id_i[s][p] != '0 && 32'(retire_id_i[s][p]) < KeyIds);
          assume (32'(shadow_q[s][retire_id_i[s][p][1:0]]) > earlier);
        end
      end
    end
  end

  // No copy changes while a subchannel has a command of its key ID in flight
  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni && key_wr_valid) begin
      for (int s = 0; s < NumSubch; s++) begin
        assert (shadow_q[s][key_wr.id[1:0]] == '0);
        assert (!store_busy[s][key_wr.id[1:0]]);
        assert (!(issue_valid_i[s] && issue_id_i[s] == key_wr.id));
      end
    end
  end

  // Show that a write can follow a wait on a busy key ID
  logic [KeyIds-1:0] waited_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int k = 0; k < KeyIds; k++) begin
        if (mgr_busy && key_busy[k] && info[k].extents == '0) waited_q[k] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      cover (key_wr_valid && waited_q[key_wr.id[1:0]]);
    end
  end

endmodule
