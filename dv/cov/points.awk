# User cover points from merged Verilator coverage data: every point, summed
# over its instances, must be hit

{
  if ($0 !~ /^C '/) next
  read_point($0)
  if (key["t"] != "user") next
  name = key["f"] ":" key["l"] " " key["o"]
  if (!(name in count)) {
    points++
    order[points] = name
    count[name] = 0
  }
  count[name] += hits
}

END {
  for (position = 1; position <= points; position++) {
    name = order[position]
    printf "%-6s %-72s %9d\n", (count[name] > 0) ? "hit" : "MISS", name, count[name]
    if (count[name] > 0) hit++
  }
  printf "cover points: %d of %d hit\n", hit, points
  if (points == 0) print "FAIL  no cover points in the data"
  exit !(points > 0 && hit == points)
}
