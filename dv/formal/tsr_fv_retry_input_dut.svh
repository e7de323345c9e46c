// The input under proof, shared by the retry harnesses. Its replies to the sequencer
// (last_issue, beats_done, page_len_err) are declared by the harness, because the sequencer
// instance needs them first.

  wire s_axis_tready;
  wire [`TSR_RETRY_OWED_W-1:0] owed_count;
  wire rd_pop;
  wire issue_valid;
  wire [59:0] issue_llr;
  wire [10:0] issue_addr;
  wire issue_first;
  wire issue_last;
  wire issue_use_old;
  wire issue_write;
  wire issue_send;
  wire issue_zero;

  tsr_retry_input u_input (.*);
