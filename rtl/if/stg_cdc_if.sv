// Signals between the configuration and DSP domains. Every receiver synchronizes.
interface stg_cdc_if;
  import stg_pkg::*;

  // In-reset flags, each raised once the other side's seen is low and held until it is high
  logic apb_rst_flag;
  logic apb_rst_seen;  // DSP side has seen apb_rst_flag
  logic dsp_rst_flag;
  logic dsp_rst_seen;  // APB side has seen dsp_rst_flag
  logic dsp_ready;  // DSP flag state is DONE

  // Commit, four-phase; mask, bank and control are stable while commit_req is high
  logic commit_req;
  group_mask_t commit_mask;
  bank_t commit_bank;
  ctrl_grp_t commit_ctrl;
  logic commit_ack;
  commit_result_e commit_result;  // changes only on the edge that raises commit_ack

  // Commands, four-phase each; served bits and status change only as an acknowledge rises
  logic [CMDS-1:0] cmd_req;
  logic [CMDS-1:0] cmd_ack;
  logic [CMDS-1:0] cmd_served;
  status_t status;

  // Histogram readout, four-phase; address stable with the request, data with the acknowledge
  logic hist_req;
  logic [8:0] hist_addr;
  logic hist_ack;
  logic hist_served;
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
      input dsp_ready,
      output commit_req,
      output commit_mask,
      output commit_bank,
      output commit_ctrl,
      input commit_ack,
      input commit_result,
      output cmd_req,
      input cmd_ack,
      input cmd_served,
      input status,
      output hist_req,
      output hist_addr,
      input hist_ack,
      input hist_served,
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
      output dsp_ready,
      input commit_req,
      input commit_mask,
      input commit_bank,
      input commit_ctrl,
      output commit_ack,
      output commit_result,
      input cmd_req,
      output cmd_ack,
      output cmd_served,
      output status,
      input hist_req,
      input hist_addr,
      output hist_ack,
      output hist_served,
      output hist_data,
      output event_level,
      input clear_req,
      output clear_ack
  );
endinterface
