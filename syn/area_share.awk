# ============================================================================
# area_share.awk  Area share of the MAC arrays from units.rpt
# ============================================================================
# Prints the MAC-array shares against the specification's 55 % (at least)
# and the table engine with the reduction unit against its 6 % (at most),
# and exits 1 when the share section or one of its lines is missing.
BEGIN {
  target["mac"]    = 55.0
  target["narrow"] = 55.0
  target["table"]  = 6.0
}

/^=== area share$/ {
  section = 1
  next
}

section && $1 == "share" && ($2 in target) {
  if ($NF !~ /^[0-9]+\.[0-9]+$/ || $(NF - 1) !~ /^[0-9]+\.[0-9]+$/) {
    printf "FAIL area share: unparsed line in %s: %s\n", FILENAME, $0
    bad = 1
    exit 1
  }
  found[$2] = 1
  if ($2 == "table") {
    met = ($NF <= target[$2])
    bound = "at most"
  } else {
    met = ($NF >= target[$2])
    bound = "at least"
  }
  printf "area share %-6s %-16s %10.1f um2 %6.2f %% (target %s %.0f %%: %s)\n",
    $2, $3, $(NF - 1), $NF, bound, target[$2], met ? "met" : "missed"
}

END {
  if (bad) {
    exit 1
  }
  if (!section || !found["mac"] || !found["narrow"] || !found["table"]) {
    printf "FAIL area share: section missing or incomplete in %s\n", FILENAME
    exit 1
  }
}
