# ============================================================================
# area_share.awk  Area share of the MAC arrays from units.rpt
# ============================================================================
# Prints both share figures against the specification's 55 % and exits 1
# when the share section or one of its two lines is missing.
BEGIN {
  target = 55.0
}

/^=== area share$/ {
  section = 1
  next
}

section && $1 == "share" && ($2 == "mac" || $2 == "narrow") {
  if ($NF !~ /^[0-9]+\.[0-9]+$/ || $(NF - 1) !~ /^[0-9]+\.[0-9]+$/) {
    printf "FAIL area share: unparsed line in %s: %s\n", FILENAME, $0
    bad = 1
    exit 1
  }
  found[$2] = 1
  printf "area share %-6s %-16s %10.1f um2 %6.2f %% (target %.0f %%: %s)\n",
    $2, $3, $(NF - 1), $NF, target, ($NF >= target) ? "met" : "missed"
}

END {
  if (bad) {
    exit 1
  }
  if (!section || !found["mac"] || !found["narrow"]) {
    printf "FAIL area share: section missing or incomplete in %s\n", FILENAME
    exit 1
  }
}
