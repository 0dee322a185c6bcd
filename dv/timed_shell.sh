#!/usr/bin/env bash
# =============================================================================
# timed_shell.sh : recipe shell that logs the time of every recipe line
# =============================================================================
# make runs it as SHELL with .SHELLFLAGS "target=TARGET log=FILE -c". Each
# line runs in bash, and its wall, user and system seconds are appended to
# FILE with the target's name. The line's own standard error goes through
# fd 3, so that only the time report reaches the log. A call without a target
# (the shell function of make) is not logged.
target=
log=/dev/null
while :; do
  case $1 in
    target=*) target=${1#target=}; shift ;;
    log=*) log=${1#log=}; shift ;;
    *) break ;;
  esac
done
if [ -z "$target" ]; then
  exec /bin/bash "$@"
fi
TIMEFORMAT="%R %U %S $target"
{ time /bin/bash "$@" 2>&3 3>&-; } 3>&2 2>>"$log"
