# Tool-specific targets
