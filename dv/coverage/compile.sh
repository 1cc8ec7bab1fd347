#!/usr/bin/env bash
# Compiler launcher for the coverage builds, given to Verilator's make as
# OBJCACHE. The benches pass -O2 in -CFLAGS, which lands after OPT_SLOW and
# OPT_FAST, so the level is appended here instead. The cold half, whose
# coverage set-up is one function of some ten thousand calls, builds at -O0
# in seconds where -O1 takes minutes. Both halves of the precompiled header
# must match the files that include them.
case " $* " in
  *pch.h.slow*) exec "$@" -O0 ;;
  *) exec "$@" -O1 ;;
esac
