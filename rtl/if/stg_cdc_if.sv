// Signals between the configuration and DSP domains. Every receiver synchronizes.
interface stg_cdc_if;
  import stg_pkg::*;

  // In-reset flags, each held until the other side has acknowledged it
  logic apb_rst_flag;
  logic apb_rst_seen;  // DSP side has seen apb_rst_flag
  logic dsp_rst_flag;
  logic dsp_rst_seen;  // APB side has seen dsp_rst_flag

  // Commit, four-phase; mask, bank and control are stable while commit_req is high
  logic commit_req;
  group_mask_t commit_mask;
  bank_t commit_bank;
  ctrl_grp_t commit_ctrl;
  logic commit_ack;
  commit_result_e commit_result;  // stable while commit_ack is high

  // Commands, four-phase each; status is stable while the snapshot acknowledge is high
  logic [CMDS-1:0] cmd_req;
  logic [CMDS-1:0] cmd_ack;
  status_t status;

  // Histogram readout, four-phase; address stable with the request, data with the acknowledge
  logic hist_req;
  logic [8:0] hist_addr;
  logic hist_ack;
  logic [15:0] hist_data;

  // Sticky DSP events as levels, cleared by a four-phase handshake per event
  logic [DSP_EVENTS-1:0] event_level;
  logic [DSP_EVENTS-1:0] clear_req;
  logic [DSP_EVENTS-1:0] clear_ack;

  modport apb(
      output apb_rst_flag,
      input apb_rst_seen,
      input dsp_rst_flag,
      output dsp_rst_seen,
      output commit_req,
      output commit_mask,
      output commit_bank,
      output commit_ctrl,
      input commit_ack,
      input commit_result,
      output cmd_req,
      input cmd_ack,
      input status,
      output hist_req,
      output hist_addr,
      input hist_ack,
      input hist_data,
      input event_level,
      output clear_req,
      input clear_ack
  );
  modport dsp(
      input apb_rst_flag,
      output apb_rst_seen,
      output dsp_rst_flag,
      input dsp_rst_seen,
      input commit_req,
      input commit_mask,
      input commit_bank,
      input commit_ctrl,
      output commit_ack,
      output commit_result,
      input cmd_req,
      output cmd_ack,
      output status,
      input hist_req,
      input hist_addr,
      output hist_ack,
      output hist_data,
      output event_level,
      input clear_req,
      output clear_ack
  );
endinterface
