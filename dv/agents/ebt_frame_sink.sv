// ebt_frame_sink: receiver of frames seen by a MAC TX monitor (scoreboard, coverage).
virtual class ebt_frame_sink;
  pure virtual function void put_tx_frame(ebt_frame f);
endclass
