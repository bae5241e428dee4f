// ebt_fn_state: the model's view of one function's configuration as the host programmed it.
class ebt_fn_state;
  bit                  enable;
  bit                  in_reset;  // flr_active
  bit                  rx_discard;
  bit           [15:0] stream_id;
  int                  txq_base;
  int                  txq_count;
  int                  rxq_base;
  int                  rxq_count;
  bit                  rss_en;
  byte unsigned        rss_key                                             [ 40];
  int                  rss_ind                                             [128];
  int                  def_rxq;  // function-relative
  ebt_sav_set          sav;  // source address check (created by the model)
  int                  event_vec;
  // Error reporting the model predicts (register map: FN_STATUS.error, FN_ERR_CAUSE bits,
  // FN_ERR_COUNT) and the function events it raises on event_vec.
  bit                  err;
  bit           [15:0] err_cause;
  int                  err_count;
  int                  n_events;
endclass
