// Grant and commit port between the commit controller and the bring-up sequencer.
interface stg_seq_if;
  import stg_pkg::*;

  logic sw_pending;  // a software commit waits for its grant or flip
  logic sw_grant;
  logic sw_abort;  // abort a granted commit that has not flipped
  logic seq_req;  // sequencer commit, held until seq_done, low for a cycle before the next
  group_mask_t seq_mask;  // GEAR and MLSE only
  gear_grp_t seq_gear;
  logic seq_mlse_en;
  logic seq_done;  // one cycle, after the sequencer commit has drained
  logic flip;  // one cycle, the tag flips on this cycle's input block

  modport ctrl(
      output sw_pending,
      input sw_grant,
      input sw_abort,
      input seq_req,
      input seq_mask,
      input seq_gear,
      input seq_mlse_en,
      output seq_done,
      output flip
  );
  modport seq(
      input sw_pending,
      output sw_grant,
      output sw_abort,
      output seq_req,
      output seq_mask,
      output seq_gear,
      output seq_mlse_en,
      input seq_done,
      input flip
  );
endinterface
