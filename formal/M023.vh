  // Until the first head after reset the counters may differ, and nothing reads them then
  wire rx_word_differs = gold_probe_rx_word != gate_probe_rx_word;
  wire r1_word_differs = gold_probe_r1_word != gate_probe_r1_word;

  always @* begin
    if ($initstate) assume (gold_probe_r1_flit == gate_probe_r1_flit);
    assert (gold_probe_packet_accept == gate_probe_packet_accept);
    assert (gold_probe_r1_valid == gate_probe_r1_valid);
    assert (gold_probe_r1_flit == gate_probe_r1_flit);
    assert (gold_probe_bellow_valid == gate_probe_bellow_valid);
    assert (!rx_word_differs || (!gold_probe_packet_accept && !gold_probe_bellow_valid));
    assert (!rx_word_differs || !(gold_probe_r1_valid && gold_probe_r1_flit[261]));
    assert (!r1_word_differs || rx_word_differs);
  end
