# Benefit tables from the BENEFIT lines of tb_benefit

function ratio(numerator, denominator) {
  return denominator == 0 ? "-" : sprintf("%.2f", numerator / denominator)
}

function percent(numerator, denominator) {
  return denominator == 0 ? "-" : sprintf("%.1f%%", 100 * numerator / denominator)
}

function row(name, f) {
  printf "| %s | %d | %d | %d | %d | %s | %s | %s | %s | %s |\n", name, f[5], f[6], f[7], f[8],
    ratio(f[10], f[9]), ratio(f[11], f[9]), percent(f[12], f[8]), percent(f[15], f[9]),
    percent(f[16], f[9])
}

function close_group() {
  if (group == "") return
  row("total", sum)
  print ""
  delete sum
}

$1 == "BENEFIT" {
  key = $3 " " $4
  if (key != group) {
    close_group()
    group = key
    printf "Load-to-verdict latency %d cycles, %s-bit counter profile\n\n", $3, $4 == "five" ? 5 : 4
    print "| Program | Instructions | Loads | Predicted | Mispredicts | Replayed per mispredict | Discarded by refetch per mispredict | Refetch fallback | Dependent branch | Store-to-load |"
    print "| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |"
  }
  for (i = 5; i <= NF; i++) {
    field[i] = $i
    sum[i] += $i
  }
  row($2, field)
  next
}

END { close_group() }
