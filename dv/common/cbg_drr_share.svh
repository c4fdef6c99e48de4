// Share check of namespaces that saturate a deficit round-robin dispatcher
// over domains and then namespaces, each within 5% of the share its weights
// give. The including testbench names its FairNs namespaces of the test and
// its NumNs namespaces in all.
function automatic void check_drr_shares(
    string test_name, int unsigned domain[FairNs], int unsigned ns_weight[FairNs],
    int unsigned dom_weight[FairNs], int unsigned done[NumNs], int unsigned total);
  real dom_total = 0.0;
  real ns_total[FairNs];
  real ideal;
  real share;
  real deviation;

  // Ideal share from the weights of the active domains and namespaces
  foreach (domain[n]) begin
    bit first_of_domain = 1'b1;
    ns_total[n] = 0.0;
    foreach (domain[m]) begin
      if (domain[m] == domain[n]) ns_total[n] += real'(ns_weight[m]);
      if ((m < n) && (domain[m] == domain[n])) first_of_domain = 1'b0;
    end
    if (first_of_domain) dom_total += real'(dom_weight[n]);
  end

  foreach (domain[n]) begin
    ideal = (real'(dom_weight[n]) / dom_total) * (real'(ns_weight[n]) / ns_total[n]);
    share = real'(done[n]) / real'(total);
    deviation = (share - ideal) / ideal;
    $display(
        "%s: namespace %0d (weight %0d) in domain %0d (weight %0d): %0d of %0d chunks, share %0.4f, ideal %0.4f, off by %0.2f%%",
        test_name, n, ns_weight[n], domain[n], dom_weight[n], done[n], total, share, ideal,
        100.0 * deviation);
    if ((deviation > 0.05) || (deviation < -0.05)) begin
      $error("namespace %0d share off by more than 5%%", n);
    end
  end
endfunction
