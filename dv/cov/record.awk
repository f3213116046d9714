# One point of Verilator coverage data, C '<key 0x02 value 0x01 ...>' count,
# read into key[] and hits
function read_point(line, record, pairs, pair, part, position) {
  record = line
  sub(/^C '/, "", record)
  hits = record
  sub(/^.*' /, "", hits)
  sub(/' [0-9]+$/, "", record)
  delete key
  pairs = split(record, pair, "\001")
  for (position = 1; position <= pairs; position++) {
    if (pair[position] == "") continue
    split(pair[position], part, "\002")
    key[part[1]] = part[2]
  }
}
