#!/bin/sh
# =============================================================================
# result.sh : verdict line of one top-level test run
# =============================================================================

name=$1
log=$2
status=$3

line=$(grep -E "^(PASS|FAIL) $name(:|\$)" "$log" | tail -n 1)
error=$(grep -m 1 -E '(^|] )(ERROR|FATAL|%Error|%Fatal)' "$log" | cut -c 1-200)

# An assertion can end the run before the testbench prints its verdict
if [ "$status" -ne 0 ] || [ -n "$error" ]; then
    case $line in
        FAIL*) ;;
        *) line="FAIL $name: exit status $status${error:+, $error}" ;;
    esac
fi
[ -n "$line" ] || line="FAIL $name: no verdict in $log"

echo "$line"
case $line in
    PASS*) exit 0 ;;
    *) exit 1 ;;
esac
