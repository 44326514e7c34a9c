// Code slot cases for the ingress and synchronizer

#pragma once

int run_slot_cases();
