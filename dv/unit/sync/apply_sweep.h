// One-slot apply sweep for the ingress and synchronizer

#pragma once

// Runs the seeds given by --first and --runs, or the one after --seed, and
// returns the exit status
int run_apply_sweep(int argc, char** argv);
