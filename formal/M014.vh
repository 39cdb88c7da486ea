  // A valid pick carries the same speculation flag in both copies
  always @* begin
    assert (gold_probe_valid_0 == gate_probe_valid_0);
    assert (gold_probe_valid_1 == gate_probe_valid_1);
    assert (gold_probe_valid_2 == gate_probe_valid_2);
    assert (gold_probe_valid_3 == gate_probe_valid_3);
    assert (!gold_probe_valid_0 || gold_probe_spec_0 == gate_probe_spec_0);
    assert (!gold_probe_valid_1 || gold_probe_spec_1 == gate_probe_spec_1);
    assert (!gold_probe_valid_2 || gold_probe_spec_2 == gate_probe_spec_2);
    assert (!gold_probe_valid_3 || gold_probe_spec_3 == gate_probe_spec_3);
  end
