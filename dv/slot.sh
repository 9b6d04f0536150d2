#!/usr/bin/env bash
# Run a command in a shared job slot
#
# usage: slot.sh COMMAND [ARG...]
# JOB_SLOTS names a folder of lock files, one per slot, shared by every stage of a run, so
# that the stages together never run more jobs than there are slots. Without it the command
# runs at once.
set -u

if [ -z "${JOB_SLOTS:-}" ]; then
  exec "$@"
fi

# Take the first free slot and hold it until the command ends
while :; do
  for lock in "$JOB_SLOTS"/slot.*; do
    exec {fd}>>"$lock"
    if flock -n "$fd"; then
      "$@"
      exit $?
    fi
    exec {fd}>&-
  done
  sleep 1
done
