# Lock rate and PLL lock times over the sorted lock times of pull-in trials (-1: no lock)
{
  if ($1 < 0) {
    failed++
  } else {
    locked++
    times[locked] = $1
  }
}

END {
  total = locked + failed
  if (total == 0) {
    print "FAIL no pull-in trials found"
    exit 1
  }

  # Wilson score interval at 95%
  p = locked / total
  z = 1.96
  centre = (p + z * z / (2 * total)) / (1 + z * z / total)
  half = z * sqrt(p * (1 - p) / total + z * z / (4 * total * total)) / (1 + z * z / total)
  low = (centre - half > 0) ? centre - half : 0
  high = (centre + half < 1) ? centre + half : 1

  if (locked > 0) {
    median = times[int(locked / 2) + 1]
    rank = int(0.95 * locked)
    if (rank < 0.95 * locked) rank++
    p95 = times[rank]
    worst = times[locked]
  } else {
    median = p95 = worst = -1
  }
  printf "PULLIN_ACQ %s dB-Hz, all seeds: %d of %d locked (95%% interval %.4f to %.4f), PLL after median %d ms, 95th percentile %d ms, worst %d ms\n", \
    cn0, locked, total, low, high, median, p95, worst
}
