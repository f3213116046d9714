# Line and branch coverage of the RTL by file, from merged Verilator coverage
# data, after the waivers. Run as
#   awk -v target=90 -v waiver_list=WAIVERS -v source_list=RTL_F -f record.awk -f summary.awk MERGED_DAT

function fail(message) {
  print "FAIL  " message
  failed = 1
}

# A waiver's lines: "rtl/x.sv:12", "rtl/x.sv:12-15" or "rtl/x.sv:*"
function parse_place(place, parts) {
  if (split(place, parts, ":") != 2) return 0
  waiver_file = parts[1]
  if (parts[2] == "*") {
    waiver_first = 0
    waiver_last = 1e9
  } else if (split(parts[2], range, "-") == 2) {
    waiver_first = range[1] + 0
    waiver_last = range[2] + 0
  } else {
    waiver_first = parts[2] + 0
    waiver_last = waiver_first
  }
  return waiver_first > 0 || parts[2] == "*"
}

function trim(text) {
  gsub(/^[ \t]+|[ \t]+$/, "", text)
  return text
}

# The source text a waiver quotes must still be on its first line, so that a
# waiver never drifts onto other code when the file changes.
function check_text(file, line, text, source, number, found) {
  if (text == "") return 1
  number = 0
  found = 0
  while ((getline source < file) > 0) {
    number++
    if (number == line) {
      found = index(source, text) > 0
      break
    }
  }
  close(file)
  return found
}

# Waivers: place | points | quoted source text | reason
function read_waivers(text, number, count, field, points) {
  number = 0
  if ((getline text < waiver_list) < 0) {
    fail("cannot read " waiver_list)
    return
  }
  do {
    number++
    if (text ~ /^[ \t]*(#|$)/) continue
    count = split(text, field, "|")
    if (count != 4 || trim(field[4]) == "" || !parse_place(trim(field[1]))) {
      fail("waiver line " number " is not 'file:lines | points | text | reason': " text)
      continue
    }
    points = trim(field[2])
    if (points !~ /^(none|all|lines|branches|if|else|elsif|case|cond_then|cond_else)$/ ||
        (points == "none" && waiver_first != 0)) {
      fail("waiver line " number " names unknown points '" points "'")
      continue
    }
    if (!check_text(waiver_file, waiver_first, trim(field[3]))) {
      fail("waiver line " number " quotes text not found on " trim(field[1]) ": " trim(field[3]))
      continue
    }
    waivers++
    waived_file[waivers] = waiver_file
    waived_first[waivers] = waiver_first
    waived_last[waivers] = waiver_last
    waived_points[waivers] = points
    waived_used[waivers] = 0
    waived_place[waivers] = trim(field[1])
  } while ((getline text < waiver_list) > 0)
  close(waiver_list)
}

# RTL sources, in order
function read_sources(text) {
  while ((getline text < source_list) > 0) {
    if (text ~ /^[ \t]*$/ || text ~ /^[+-]/) continue
    sources++
    source_name[sources] = text
  }
  close(source_list)
  if (sources == 0) fail("no RTL sources in " source_list)
}

BEGIN {
  read_waivers()
  read_sources()
}

# Coverage points: C '<key 0x02 value 0x01 ...>' count
{
  if ($0 !~ /^C '/) next
  read_point($0)
  file = key["f"]
  if (file !~ /^rtl\//) next
  kind = key["t"]
  arm = key["o"]
  seen_file[file] = 1

  # Every instance of a point counts for the same source line. A point holds
  # its own line and the lines of its block (S), so the lines inside an arm
  # belong to the branch point of that arm.
  if (kind == "branch") {
    name = file SUBSEP key["l"] SUBSEP key["n"] SUBSEP arm
    if (!(name in branch_hits)) {
      branch_hits[name] = 0
      branch_file[name] = file
      branch_line[name] = key["l"] + 0
      branch_arm[name] = arm
    }
    branch_hits[name] += hits
  }
  if (kind == "line" || kind == "branch") {
    spans = split(key["l"] (key["S"] == "" ? "" : "," key["S"]), span, ",")
    for (position = 1; position <= spans; position++) {
      if (split(span[position], bound, "-") == 2) {
        first = bound[1] + 0
        last = bound[2] + 0
      } else {
        first = bound[1] + 0
        last = first
      }
      for (line = first; line <= last; line++) {
        name = file SUBSEP line
        if (!(name in line_hits)) line_hits[name] = 0
        line_hits[name] += hits
      }
    }
  }
  next
}

function waived(file, line, type, arm, entry) {
  for (entry = 1; entry <= waivers; entry++) {
    if (waived_file[entry] != file || line < waived_first[entry] || line > waived_last[entry]) continue
    if (waived_points[entry] == "all" || waived_points[entry] == type ||
        (type == "branches" && waived_points[entry] == arm)) {
      waived_used[entry]++
      return 1
    }
  }
  return 0
}

END {
  for (name in line_hits) {
    split(name, part, SUBSEP)
    if (waived(part[1], part[2] + 0, "lines", "")) {
      lines_waived[part[1]]++
      continue
    }
    lines_total[part[1]]++
    if (line_hits[name] > 0) lines_hit[part[1]]++
  }
  for (name in branch_hits) {
    file = branch_file[name]
    if (waived(file, branch_line[name], "branches", branch_arm[name])) {
      branches_waived[file]++
      continue
    }
    branches_total[file]++
    if (branch_hits[name] > 0) branches_hit[file]++
  }

  printf "%-34s %15s %8s %15s %8s %7s\n", "file", "lines", "", "branches", "", "waived"
  for (position = 1; position <= sources; position++) {
    file = source_name[position]
    whole = ""
    for (entry = 1; entry <= waivers; entry++)
      if (waived_file[entry] == file && waived_first[entry] == 0) whole = waived_points[entry]
    if (whole == "none" && (file in seen_file)) fail(file ": waived as having no coverage points, but has some")
    if (!(file in seen_file)) {
      if (whole == "") fail(file ": no coverage data and no waiver")
      else printf "%-34s %15s\n", file, whole == "none" ? "no points" : "waived"
      continue
    }
    line_count = lines_total[file] + 0
    branch_count = branches_total[file] + 0
    printf "%-34s %15s %7.1f%% %15s %7.1f%% %7d\n", file,
      (lines_hit[file] + 0) "/" line_count, line_count ? 100 * lines_hit[file] / line_count : 100,
      (branches_hit[file] + 0) "/" branch_count, branch_count ? 100 * branches_hit[file] / branch_count : 100,
      lines_waived[file] + branches_waived[file]
    all_lines += line_count
    all_lines_hit += lines_hit[file]
    all_branches += branch_count
    all_branches_hit += branches_hit[file]
  }
  for (file in seen_file) {
    listed = 0
    for (position = 1; position <= sources; position++) if (source_name[position] == file) listed = 1
    if (!listed) fail(file ": coverage data for a file not in the RTL list")
  }

  line_percent = all_lines ? 100 * all_lines_hit / all_lines : 0
  branch_percent = all_branches ? 100 * all_branches_hit / all_branches : 0
  printf "%-34s %15s %7.1f%% %15s %7.1f%%\n", "total",
    all_lines_hit "/" all_lines, line_percent, all_branches_hit "/" all_branches, branch_percent

  # A waiver that matches nothing is stale
  for (entry = 1; entry <= waivers; entry++)
    if (!waived_used[entry] && waived_first[entry] > 0)
      fail("waiver " waived_place[entry] " (" waived_points[entry] ") matches no coverage point")

  if (all_lines == 0) fail("no coverage points read")
  if (line_percent < target) fail(sprintf("line coverage %.1f%% is under %g%%", line_percent, target))
  if (branch_percent < target) fail(sprintf("branch coverage %.1f%% is under %g%%", branch_percent, target))
  exit failed
}
