# Sync markers dropped by a full hit buffer, and the summaries after them
