// Receive front test build, full configuration

#pragma once

#include "Vtb_afe.h"

using TbTop = Vtb_afe;
