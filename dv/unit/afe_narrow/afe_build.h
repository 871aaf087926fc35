// Receive front test build, two lanes of two channels

#pragma once

#define AFE_LANES 2
#define AFE_CHANNELS 2

#include "Vtb_afe_narrow.h"

using TbTop = Vtb_afe_narrow;
